# worst slack, total negative slack and failing ends of each corner, on the
# extracted parasitics of the final step
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack]
    if {[llength $worst] == 0} {
      puts $report "$corner $check none"
      continue
    }
    set worst_slack [get_property [lindex $worst 0] slack]

    set total 0.0
    set failing [find_timing_paths -path_delay $delay -corner $corner -slack_max -0.001 \
      -group_path_count 1000000 -endpoint_path_count 1]
    foreach path $failing {
      set total [expr {$total + [get_property $path slack]}]
    }
    puts $report [format "%s %s worst %.2f tns %.2f failing %d" $corner $check $worst_slack \
      $total [llength $failing]]
  }
}

close $report
