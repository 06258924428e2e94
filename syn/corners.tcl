# Worst slack at each corner after layout

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts $report "$corner $check none"
    } else {
      puts $report "$corner $check [get_property [lindex $paths 0] slack]"
    }
  }
}
close $report
