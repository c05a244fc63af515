# CLOCK
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# PORT DELAYS
# Synchronous ports get separate maximum and minimum delays. The external
# devices are assumed to launch and capture on the same clock. The same file
# serves wv_top and a unit taken alone for layout.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk [all_inputs -no_clocks]
set_input_delay -min 0.5 -clock clk [all_inputs -no_clocks]
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min -0.5 -clock clk [all_outputs]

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
