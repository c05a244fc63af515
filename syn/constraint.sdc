# CLOCK
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]
# Setup takes 0.3 ns for jitter and skew. Hold compares launch and capture on
# the same edge, so period jitter drops out of it. Once the tree is built its
# skew is propagated, and 0.1 ns stays for variation inside the unit. A path
# between two units keeps this 0.1 ns at each end, and the integration must
# hold the clock skew between the registers of any two units to the second
# 0.1 ns.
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
# that edge. The hold uncertainty above, kept at both ends, covers the skew
# between the two units.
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

# Sets the budget of one unit port on the design port named design_port. The
# glue of wv_top sees each unit port from the other side, so it takes the
# rest of the period (1 - share) with the opposite direction.
proc set_port_budget {design_port share complement clk_period io_ref} {
  set budget_ports [get_ports -quiet $design_port]
  if {[llength $budget_ports] == 0} {
    error "[current_design] has no port $design_port of the unit budget"
  }
  set direction [get_property [lindex $budget_ports 0] direction]

  # Ranges of bits
  if {[llength $share] == 1} {
    set groups [list $share $budget_ports]
  } else {
    set groups {}
    foreach {first last bit_share} $share {
      set bits {}
      for {set bit $first} {$bit <= $last} {incr bit} {
        set bit_port [get_ports -quiet "$design_port\[$bit\]"]
        if {[llength $bit_port] != 1} {
          error "[current_design] has no port bit $design_port\[$bit\] of the unit budget"
        }
        lappend bits $bit_port
      }
      lappend groups $bit_share $bits
    }
  }

  foreach {bit_share bits} $groups {
    if {$complement} {
      set bit_share [expr {1.0 - $bit_share}]
    }
    set delay [expr {$bit_share * $clk_period}]
    if {$direction == "input"} {
      set_input_delay -max $delay -clock clk -reference_pin $io_ref $bits
    } else {
      set_output_delay -max $delay -clock clk -reference_pin $io_ref $bits
    }
  }
}

set design [current_design]
if {[dict exists $unit_budget $design]} {
  dict for {port share} [dict get $unit_budget $design] {
    set_port_budget $port $share 0 $clk_period $io_ref
  }
}

# GLUE OF WV_TOP
# The glue run (syn/glue.tcl) keeps the logic of wv_top and its register
# windows and turns the port of every other unit that this logic reads or
# drives into a port named unit__port. Such a port takes 70% of the period,
# or the rest of its unit's budget.
set glue_ports [get_ports -quiet wv_*__*]
if {[llength $glue_ports] > 0} {
  set_input_delay -max [expr {0.70 * $clk_period}] -clock clk -reference_pin $io_ref \
    [get_ports -quiet -filter "direction == input" wv_*__*]
  set_output_delay -max [expr {0.70 * $clk_period}] -clock clk -reference_pin $io_ref \
    [get_ports -quiet -filter "direction == output" wv_*__*]
  dict for {unit ports} $unit_budget {
    dict for {port share} $ports {
      if {[llength [get_ports -quiet "${unit}__$port"]] > 0} {
        set_port_budget "${unit}__$port" $share 1 $clk_period $io_ref
      }
    }
  }

  # A path from a glue input straight to a glue output runs between two
  # units, each of which keeps the hold uncertainty and a minimum delay of 0
  # at its own port. Delay added here only helps, so hold is not timed from
  # port to port. Hold of the glue's own flops is timed as usual.
  set_false_path -hold \
    -from [get_ports -quiet -filter "direction == input" wv_*__*] \
    -to [get_ports -quiet -filter "direction == output" wv_*__*]
}

# ASYNCHRONOUS INPUTS
# The pins rst_n, presetn, stage_fault_n and ring_out have no timing relation
# to clk. stage_fault_n and ring_out pass through two-flop synchronizers.
# rst_n and presetn are asserted asynchronously and released through the
# reset synchronizers, so only the synchronizer flops see the pin, and a
# release there may be metastable by design. These four are pins only in
# wv_top and wv_reset_ctrl (stage_fault_n and ring_out also in the units that
# take them). In every other unit rst_n and apb_rst_n are synchronizer
# outputs, released on a clock edge, so they stay timed under the budget and
# their recovery and removal checks hold at every flop. Their delays are set
# only to keep every port constrained.
set async_names {stage_fault_n* ring_out}
if {$design in {wv_top wv_reset_ctrl}} {
  lappend async_names rst_n presetn
}
set async_inputs [get_ports -quiet -filter "direction == input" $async_names]
if {[llength $async_inputs] > 0} {
  set_input_delay -max 0.0 -clock clk $async_inputs
  set_input_delay -min 0.0 -clock clk $async_inputs
  set_false_path -from $async_inputs
}

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 [all_inputs]
