# CLOCK
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]
# Setup takes 0.3 ns for jitter and skew. Hold compares launch and capture on
# the same edge, so period jitter drops out of it; once the tree is built its
# skew is propagated, and 0.1 ns stays for variation inside a unit and for the
# skew between units on the one tree of the chip.
set_clock_uncertainty -setup 0.3 [get_clocks clk]
set_clock_uncertainty -hold 0.1 [get_clocks clk]

# PORT DELAYS
# Synchronous ports get separate maximum and minimum delays. The same file
# serves wv_top and a unit taken alone for layout, and a unit's ports stand
# for the neighbouring unit's registers, which sit on the same clock tree. So
# the delays are taken from the clock at one of this unit's own register clock
# pins (-reference_pin) rather than from the ideal clock at the clk port: the
# neighbour's launch and capture carry the same insertion delay as this unit's.
# Before the tree is built that pin has no latency, which is the ideal clock.
# Every port starts at 30% of the period, which is what a top-level pin keeps.
# Minimum delays are 0 on both sides: no unit output may change before the
# clock edge at the registers, and no unit counts on its input holding after
# that edge. The hold uncertainty above covers the skew between the two units.
set io_ref [lindex [all_registers -clock_pins] 0]
set sync_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $io_ref $sync_inputs
set_input_delay -min 0.0 -clock clk -reference_pin $io_ref $sync_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $io_ref [all_outputs]
set_output_delay -min 0.0 -clock clk -reference_pin $io_ref [all_outputs]

# UNIT PORT BUDGET
# Each bit of a unit-to-unit bus is split at the time A after the clock by
# which the source unit must drive it: 20% of the period from a register,
# 70% from logic into registers only, and 45% from logic into logic. The
# source bit gets 1 - A as output delay and every destination bit A plus 10%
# as input delay, the 10% being kept for the gates of wv_top and the wire
# between the units. unit_budget.tcl is kept by hand and lists the ports with
# a bit that differs from 30%, as one delay or as ranges of bits. WV_ROOT
# must be set, because a unit timed without its budget would pass paths that
# do not compose.
if {![info exists ::env(WV_ROOT)]} {
  error "WV_ROOT is not set, so syn/unit_budget.tcl cannot be read"
}
source $::env(WV_ROOT)/syn/unit_budget.tcl
set design [current_design]
if {[dict exists $unit_budget $design]} {
  dict for {port shares} [dict get $unit_budget $design] {
    set budget_ports [get_ports -quiet $port]
    if {[llength $budget_ports] == 0} {
      error "$design has no port $port of the unit budget"
    }
    set direction [get_property [lindex $budget_ports 0] direction]

    # Ranges of bits
    if {[llength $shares] == 1} {
      set groups [list $shares $budget_ports]
    } else {
      set groups {}
      foreach {first last share} $shares {
        set bits {}
        for {set bit $first} {$bit <= $last} {incr bit} {
          set bit_port [get_ports -quiet "$port\[$bit\]"]
          if {[llength $bit_port] != 1} {
            error "$design has no port bit $port\[$bit\] of the unit budget"
          }
          lappend bits $bit_port
        }
        lappend groups $share $bits
      }
    }

    foreach {share bits} $groups {
      set delay [expr {$share * $clk_period}]
      if {$direction == "input"} {
        set_input_delay -max $delay -clock clk -reference_pin $io_ref $bits
      } else {
        set_output_delay -max $delay -clock clk -reference_pin $io_ref $bits
      }
    }
  }
}

# ASYNCHRONOUS INPUTS
# These pass through two-flop synchronizers or are asynchronous resets, so no
# timing relation to clk exists. Their delays are set only to keep every port
# constrained. The core_rst_n input of wv_regs stays timed, because the APB
# response also reads it as data to refuse an access while the core is in
# reset.
set async_inputs [get_ports -quiet -filter "direction == input" {rst_n presetn apb_rst_n stage_fault_n* ring_out}]
set_input_delay -max 0.0 -clock clk $async_inputs
set_input_delay -min 0.0 -clock clk $async_inputs
set_false_path -from $async_inputs

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 [all_inputs]
