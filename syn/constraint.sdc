current_design wv_top

# CLOCK
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# PORT DELAYS
# Synchronous ports get separate maximum and minimum delays. The external
# devices are assumed to launch and capture on the same clock.
set sync_inputs [list psel penable pwrite paddr* pwdata* pstrb* pprot* \
  vadc_strobe vadc_valid vadc_data* iadc_strobe iadc_valid iadc_phase* \
  iadc_data* sadc_strobe sadc_valid sadc_channel sadc_data* cmd_valid \
  cmd_target* cmd_slew*]
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk [get_ports $sync_inputs]
set_input_delay -min 0.5 -clock clk [get_ports $sync_inputs]
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min -0.5 -clock clk [all_outputs]

# ASYNCHRONOUS INPUTS
# These pass through two-flop synchronizers, so no timing relation to clk
# exists. Their delays are set only to keep every port constrained.
set async_inputs [list rst_n presetn stage_fault_n* ring_out]
set_input_delay -max 0.0 -clock clk [get_ports $async_inputs]
set_input_delay -min 0.0 -clock clk [get_ports $async_inputs]
set_false_path -from [get_ports $async_inputs]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 [all_inputs]
