# worst slack, total negative slack and failing ends of each corner, on the
# extracted parasitics of the final step, then the paths between the two
# clocks of a unit that has both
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

if {[llength [get_clocks -quiet fe_clk]]} {
  foreach corner $::env(CORNERS) {
    foreach {from to} {core_clk fe_clk fe_clk core_clk} {
      foreach {check delay} {setup max hold min} {
        set paths [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] \
          -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1000000 \
          -endpoint_path_count 1]
        set failing 0
        foreach path $paths {
          if {[get_property $path slack] < 0} {
            incr failing
          }
        }
        set worst [expr {[llength $paths] ? [get_property [lindex $paths 0] slack] : "none"}]
        if {$worst eq "none"} {
          puts $report "$corner crossing $from $to $check none"
        } else {
          puts $report [format "%s crossing %s %s %s worst %.2f paths %d failing %d" $corner \
            $from $to $check $worst [llength $paths] $failing]
        }
      }
    }
  }
}

close $report
