# Worst setup, hold, recovery and removal slack of each corner after the
# final report, as the flow's own reports give only the worst over both
# corners, and the launch skew of the PWM pins where the design has them. A
# failed search is written as such, so make pnr-report fails on it and the
# run does not.
source $::env(WV_ROOT)/syn/edge_skew.tcl

proc worst_path {corner delay args} {
  lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack {*}$args] 0
}

set corner_file [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min recovery max removal min} {
    set options {}
    if {$check in {recovery removal}} {
      set options [list -to $async_pins]
    }
    if {$check in {recovery removal} && !$::sta_recovery_removal_checks_enabled} {
      puts $corner_file "$corner $check failed: recovery and removal checks are off"
    } elseif {[llength $options] > 0 && [llength $async_pins] == 0} {
      puts $corner_file "$corner $check unconstrained"
    } elseif {[catch {worst_path $corner $delay {*}$options} path]} {
      puts $corner_file "$corner $check failed: $path"
    } elseif {$path == ""} {
      puts $corner_file "$corner $check unconstrained"
    } else {
      puts $corner_file "$corner $check [sta::format_time [$path slack] 4]"
    }
  }

  # LAUNCH SKEW
  if {[llength [pwm_pins]] > 0} {
    if {[catch {worst_edge_skew -scenes $corner} skew]} {
      puts $corner_file "$corner edge_skew failed: $skew"
    } else {
      puts $corner_file [format "%s edge_skew %.4f budget %.4f" $corner $skew $edge_skew_budget]
    }
  }
}
close $corner_file
