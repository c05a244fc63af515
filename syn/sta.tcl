# Slow-corner setup timing of the synthesized netlist, before placement
read_liberty $::env(PLATFORM_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_verilog $::env(NETLIST)
link_design $::env(STA_TOP)
read_sdc syn/constraint.sdc

# The reset trees are unbuffered until placement, so their recovery and
# removal checks and the paths that start at the reset synchronizers are
# left out here. Only data pins are timed.
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_cells -quiet {u_reset_ctrl.u_*_rst_sync.*}]

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1
report_tns
report_worst_slack -max
