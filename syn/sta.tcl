# Slow-corner timing of the synthesized netlist, before placement
read_lef $::env(PLATFORM_DIR)/lef/sg13g2_tech.lef
read_lef $::env(PLATFORM_DIR)/lef/sg13g2_stdcell.lef
read_liberty $::env(PLATFORM_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_verilog $::env(NETLIST)
link_design $::env(STA_TOP)
read_sdc syn/constraint.sdc

# The reset trees are unbuffered as synthesized, so the setup figures below
# time data pins only, and in the whole design the paths that start at the
# reset synchronizers are left out of them. Recovery and removal follow
# after fanout repair.
set sta_recovery_removal_checks_enabled 0
set reset_syncs [get_cells -quiet {u_reset_ctrl.u_*_rst_sync.*}]
if {[llength $reset_syncs] > 0} {
  set_false_path -from $reset_syncs
}

# UNBUFFERED NETLIST
puts "=== unbuffered"
report_tns
report_worst_slack -max

# AFTER FANOUT REPAIR
# Synthesis leaves high-fanout nets on a single driver. The layout flow
# buffers them in repair_design before anything else is timed, so the same
# repair is run here, with the wire-load model in place of placement.
puts "=== after repair_design"
repair_design
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1
report_tns
report_worst_slack -max

# PORT PATHS
puts "=== from inputs"
report_checks -path_delay max -from [all_inputs] -format end
puts "=== to outputs"
report_checks -path_delay max -to [all_outputs] -format end

# RECOVERY AND REMOVAL
# repair_design leaves an input port unbuffered, so in a unit taken alone a
# reset port with many loads misses recovery here by far. The layout flow
# buffers it.
puts "=== recovery and removal after repair_design"
set sta_recovery_removal_checks_enabled 1
if {[llength $reset_syncs] > 0} {
  unset_path_exceptions -from $reset_syncs
}
set async_pins [all_registers -async_pins]
foreach {check delay} {recovery max removal min} {
  set path [lindex [find_timing_paths -to $async_pins -path_delay $delay -sort_by_slack] 0]
  if {$path == ""} {
    puts "worst $check slack unconstrained"
  } else {
    puts "worst $check slack [sta::format_time [$path slack] 4] at [get_full_name [$path pin]]"
  }
}
