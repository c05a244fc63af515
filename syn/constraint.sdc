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
# Maximum: 30% of the period on each side of a unit-to-unit path, so that an
# unregistered path split between two units still fits the period.
# Minimum: 0 on both sides, that is, no unit output may change before the clock
# edge at the registers, and no unit counts on its input holding after that
# edge. The hold uncertainty above covers the skew between the two units.
set io_ref [lindex [all_registers -clock_pins] 0]
set sync_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $io_ref $sync_inputs
set_input_delay -min 0.0 -clock clk -reference_pin $io_ref $sync_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk -reference_pin $io_ref [all_outputs]
set_output_delay -min 0.0 -clock clk -reference_pin $io_ref [all_outputs]

# ASYNCHRONOUS INPUTS
# These pass through two-flop synchronizers or are asynchronous resets, so no
# timing relation to clk exists. Their delays are set only to keep every port
# constrained.
set async_inputs [get_ports -quiet {rst_n presetn stage_fault_n* ring_out}]
set_input_delay -max 0.0 -clock clk $async_inputs
set_input_delay -min 0.0 -clock clk $async_inputs
set_false_path -from $async_inputs

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 [all_inputs]
