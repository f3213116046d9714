# Worst setup and hold slack of each corner, after the flow's final report

set out [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $out "corner check slack_ps endpoint"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_end [lindex [find_timing_paths -scenes $corner -path_delay $delay -sort_by_slack] 0]
    puts $out [format "%s %s %.1f %s" $corner $check [expr {[$path_end slack] * 1e12}] \
                 [get_full_name [$path_end pin]]]
  }
}
close $out
