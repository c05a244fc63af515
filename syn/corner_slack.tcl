# Worst setup, hold, recovery and removal slack of each corner after the
# final report, as the flow's own reports give only the worst over both
# corners. A failed search is written as such, so make pnr-report fails on
# it and the run does not.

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
}
close $corner_file
