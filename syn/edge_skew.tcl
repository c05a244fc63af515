# Each PWM pin is the AND of a flop on the rising and a flop on the falling
# clock edge (wv_pwm_edge_cell). A difference between the two launch paths
# moves every off edge launched on the falling edge, and the calibration
# cannot see it, so it is bounded here. The DPWM error budget leaves
# 1 - 0.48 - 0.42 - 1/32 = 0.069 fine LSB (2.1 ps) for it.
set edge_skew_budget 0.0021

# A pattern with a bus index stops OpenSTA where the bus does not exist
proc pwm_pins {} {
  set pins {}
  foreach pin [get_ports -quiet pwm*] {
    if {[regexp {^pwm\[[0-9]+\]$} [get_full_name $pin]]} {
      lappend pins $pin
    }
  }
  return $pins
}

# Falling-edge launch less rising-edge launch at every pwm bit, in ns, each
# from its own clock edge at the clock port, so the tree and the clock
# inverter of the falling-edge flop are included once the tree is built.
# The pin falls in both cases, as an off edge does. Returns the worst value
# of the design, or raises an error when a pin does not fan in from exactly
# one flop of each kind.
proc worst_edge_skew {args} {
  set half_period [expr {[get_property [get_clocks clk] period] / 2.0}]
  set worst {}
  foreach pin [pwm_pins] {
    set launch {}
    foreach start [get_fanin -to $pin -startpoints_only -flat] {
      set name [get_full_name $start]
      if {[string match *u_edge_cell.rise_q*/CLK $name]} {
        set kind rise
        set edge 0.0
      } elseif {[string match *u_edge_cell.fall_q*/CLK $name]} {
        set kind fall
        set edge $half_period
      } else {
        continue
      }
      if {[dict exists $launch $kind]} {
        error "[get_full_name $pin] has two $kind launch flops"
      }
      set path [lindex [find_timing_paths -from $start -fall_to $pin -path_delay max {*}$args] 0]
      if {$path == ""} {
        error "no path from $name to [get_full_name $pin]"
      }
      dict set launch $kind [expr {[$path data_arrival_time] * 1e9 - $edge}]
    }
    if {[dict size $launch] != 2} {
      error "[get_full_name $pin] has no rising and falling launch flop"
    }
    set skew [expr {[dict get $launch fall] - [dict get $launch rise]}]
    if {$worst == "" || abs($skew) > abs($worst)} {
      set worst $skew
    }
  }
  if {$worst == ""} {
    error "no pwm pin"
  }
  return $worst
}
