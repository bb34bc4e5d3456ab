# The nets of the top have no parasitics and the clocks reach each unit's
# clock pin with no delay of the top, so the setup uncertainty of the block
# constraints stays in for the wires and tree that the top would add.
set top $::env(BLOCK_TOP)
set netlists $::env(BLOCK_NETLISTS)
set parasitics $::env(BLOCK_PARASITICS)
set constraints $::env(BLOCK_SDC)
set reports $::env(REPORTS_DIR)
set library_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

foreach file [concat $netlists [dict values $parasitics] [list $constraints]] {
  if {![file readable $file]} {
    puts "block timing: no file $file"
    exit 1
  }
}

# corners of the layout flow, the macros' one corner serving both
define_corners WC BC
foreach {corner process} {WC SS BC FF} {
  foreach group {AO_RVT_%s_nldm_211120.lib.gz INVBUF_RVT_%s_nldm_220122.lib.gz
    OA_RVT_%s_nldm_211120.lib.gz SEQ_RVT_%s_nldm_220123.lib SIMPLE_RVT_%s_nldm_211120.lib.gz} {
    read_liberty -corner $corner $library_dir/asap7sc7p5t_[format $group $process]
  }
  foreach macro [lsort [glob $library_dir/fakeram7_*.lib]] {
    read_liberty -corner $corner $macro
  }
}

foreach netlist $netlists {
  read_verilog $netlist
}
if {![link_design -no_black_boxes $top]} {
  puts "block timing: $top does not link, a unit or cell is missing"
  exit 1
}

# each unit's parasitics under every instance of it, both lanes from one file
set units [get_cells -filter "is_hierarchical == 1" *]
set modules {}
foreach unit $units {
  set module [get_property $unit ref_name]
  if {![dict exists $parasitics $module]} {
    puts "block timing: no parasitics for [get_full_name $unit] ($module)"
    exit 1
  }
  read_spef -path [get_full_name $unit] [dict get $parasitics $module]
  lappend modules $module
}
foreach module [dict keys $parasitics] {
  if {$module ni $modules} {
    puts "block timing: no instance of $module in $top"
    exit 1
  }
}

read_sdc $constraints
set_propagated_clock [all_clocks]

# the unit layouts' report of each corner and of the crossings
set ::env(CORNERS) {WC BC}
source [file join [file dirname [info script]] corner_report.tcl]

proc path_line {corner check path} {
  set clocks "[get_name [get_property $path startpoint_clock]] [get_name [get_property $path endpoint_clock]]"
  format "%s %-5s %8.2f  %-17s %s -> %s" $corner $check [get_property $path slack] $clocks \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]
}

# register clock pins of the units and of the top's own logic, and the
# input pins of each unit
set unit_clocks {}
set top_clocks {}
foreach pin [all_registers -clock_pins] {
  if {[llength [split [get_full_name $pin] /]] > 2} {
    lappend unit_clocks $pin
  } else {
    lappend top_clocks $pin
  }
}
set inputs {}
foreach unit $units {
  dict set inputs [get_full_name $unit] [get_pins -filter "direction == input" [get_full_name $unit]/*]
}

set detail [open $reports/block_paths.rpt w]

# A pin's earliest arrival is its fast corner one and its latest the slow
# corner one, because the clocks have one path to each register.
puts $detail "clock arrival at the registers in ps (BC earliest latest, WC earliest latest)"
set arrivals {}
foreach pin [concat $unit_clocks $top_clocks] {
  set parts [split [get_full_name $pin] /]
  set unit [expr {[llength $parts] > 2 ? [lindex $parts 0] : "top"}]
  set clock [get_name [lindex [get_property $pin clocks] 0]]
  dict lappend arrivals "$unit $clock" [list [get_property $pin arrival_min_rise] \
    [get_property $pin arrival_max_rise]]
}
foreach key [lsort [dict keys $arrivals]] {
  set early [lsort -real -index 0 [dict get $arrivals $key]]
  set late [lsort -real -index 1 [dict get $arrivals $key]]
  puts $detail [format "%-33s %8.2f %8.2f %8.2f %8.2f" $key [lindex $early 0 0] [lindex $early end 0] \
    [lindex $late 0 1] [lindex $late end 1]]
}

# worst paths into each unit from other units and from the top's own logic
puts $detail "\nworst paths into each unit (corner, check, slack in ps, clocks, start, end)"
foreach {corner check delay} {WC setup max BC hold min WC hold min BC setup max} {
  puts $detail ""
  dict for {name pins} $inputs {
    foreach {starts count} [list $unit_clocks 3 $top_clocks 1] {
      foreach path [find_timing_paths -from $starts -through $pins -path_delay $delay -corner $corner \
        -sort_by_slack -group_path_count 100 -endpoint_path_count 1] {
        if {$count > 0 && [string first $name/ [get_full_name [get_property $path startpoint]]] != 0} {
          puts $detail [path_line $corner $check $path]
          incr count -1
        }
      }
    }
  }
}

puts $detail "\nfailing paths, one for each failing end"
foreach {corner check delay} {WC setup max BC hold min WC hold min BC setup max} {
  foreach path [find_timing_paths -path_delay $delay -corner $corner -slack_max -0.001 -sort_by_slack \
    -group_path_count 100 -endpoint_path_count 1] {
    puts $detail [path_line $corner $check $path]
  }
}

# the worst paths between the clocks, then those that enter a unit from
# outside it, such as the intake's FIFO storage read by the ring writer
puts $detail "\nworst paths between the clocks, then those into a unit"
foreach {corner check delay} {WC setup max BC hold min WC hold min BC setup max} {
  foreach {from to} {fe_clk core_clk core_clk fe_clk} {
    foreach through [list {} [list -through [concat {*}[dict values $inputs]]]] {
      foreach path [find_timing_paths -from [get_clocks $from] {*}$through -to [get_clocks $to] \
        -path_delay $delay -corner $corner -sort_by_slack -group_path_count 3 -endpoint_path_count 1] {
        puts $detail [path_line $corner $check $path]
      }
    }
  }
}

puts $detail "\nparasitics"
close $detail
report_parasitic_annotation >> $reports/block_paths.rpt

report_checks -path_delay max -corner WC -format full_clock_expanded > $reports/block_setup_wc.rpt
report_checks -path_delay min -corner BC -format full_clock_expanded > $reports/block_hold_bc.rpt
