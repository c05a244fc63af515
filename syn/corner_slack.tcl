# Worst setup and hold slack of each corner after the final report, as the
# flow's own reports give only the worst over both corners. A failed search
# is written as such, so make pnr-report fails on it and the run does not.
set corner_file [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    if { [catch {
      lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0
    } path] } {
      puts $corner_file "$corner $check failed: $path"
    } elseif { $path == "" } {
      puts $corner_file "$corner $check unconstrained"
    } else {
      puts $corner_file "$corner $check [sta::format_time [$path slack] 4]"
    }
  }
}
close $corner_file
