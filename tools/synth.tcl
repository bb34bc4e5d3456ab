# usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR LIBERTY...
lassign $argv top file_list sdc out_dir
set libraries [lrange $argv 4 end]
if {[info exists env(GATESYN_THREADS)]} {
  set_thread_count $env(GATESYN_THREADS)
}

# expand a file list, -F paths relative to the list and -f to the current folder
proc list_files {list_file} {
  set files {}
  set base [file dirname $list_file]
  set handle [open $list_file]
  set text [regsub -all -line {//.*$|#.*$} [read $handle] ""]
  close $handle
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-F"} {
      incr index
      lappend files {*}[list_files [file join $base [lindex $words $index]]]
    } elseif {$word eq "-f"} {
      incr index
      lappend files {*}[list_files [lindex $words $index]]
    } elseif {[string match {[-+]*} $word]} {
      error "synth: option $word of $list_file is not taken here"
    } else {
      lappend files [file join $base $word]
    }
  }
  return $files
}

set_design_rules -same_polarity
foreach library $libraries {
  read_liberty $library
}
if {[info exists env(SYNTH_DONT_USE)] && $env(SYNTH_DONT_USE) ne ""} {
  set_dont_use $env(SYNTH_DONT_USE)
}

# top parameters as NAME=VALUE words, for a unit at the sizes of a smaller build
set parameters {}
if {[info exists env(SYNTH_PARAMETERS)]} {
  foreach word $env(SYNTH_PARAMETERS) {
    lappend parameters -parameter $word
  }
}
read_rtl -top $top {*}$parameters {*}[list_files $file_list]
link_design $top
read_sdc $sdc

# a trade-off frees the period, to show how far a block is from its limit
set options {}
if {[info exists env(SYNTH_TRADEOFF)] && $env(SYNTH_TRADEOFF) ne ""} {
  lappend options -tradeoff $env(SYNTH_TRADEOFF)
}

# the stages of synthesis guide the equivalence check of the netlist
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  lappend options -stages $env(SYNTH_STAGES)
}
synthesize {*}$options

write_netlist $out_dir/$top.v

# reports
report_results > $out_dir/$top.results.txt
report_estimate -path_count 3 > $out_dir/$top.estimate.txt
report_checks -path_count 3 > $out_dir/$top.checks.txt
report_cell_usage > $out_dir/$top.cells.txt
report_memories > $out_dir/$top.memories.txt
