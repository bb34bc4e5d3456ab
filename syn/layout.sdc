# clocks, in the picoseconds of the cell libraries
set core_period 2444
set fe_period 12219

# the intake names its core clock core_clk, every other unit clk
foreach name {core_clk clk} {
  set port [get_ports -quiet $name]
  if {[llength $port]} {
    create_clock -name core_clk -period $core_period $port
  }
}

set fe_port [get_ports -quiet fe_clk]
if {[llength $fe_port]} {
  create_clock -name fe_clk -period $fe_period $fe_port

  # paths between the clocks held to one core period, as in the block
  # constraints
  foreach {from to} {core_clk fe_clk fe_clk core_clk} {
    set_max_delay $core_period -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
    set_min_delay 0 -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
  }
}

# port budgets, as shares of the period of the port's clock
set core_input_max [expr {0.30 * $core_period}]
set core_input_min [expr {0.05 * $core_period}]
set core_output_max [expr {0.30 * $core_period}]
set core_output_min [expr {-0.02 * $core_period}]
set fe_input_max [expr {0.30 * $fe_period}]
set fe_input_min [expr {0.05 * $fe_period}]
set fe_output_max [expr {0.30 * $fe_period}]
set fe_output_min [expr {-0.02 * $fe_period}]

# ports of the front-end side of the intake and the measurement unit
set fe_patterns {fe_rst_n l1_valid l1_i* l1_q* e5_valid e5_i* e5_q* e5_sb agc_* fe_tick* time_mark pps_out}

proc on_fe_clock {port} {
  foreach pattern $::fe_patterns {
    if {[string match $pattern [get_name $port]]} {
      return 1
    }
  }
  return 0
}

set core_inputs {}
set fe_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[on_fe_clock $port]} {
    lappend fe_inputs $port
  } else {
    lappend core_inputs $port
  }
}

set core_outputs {}
set fe_outputs {}
foreach port [all_outputs] {
  if {[on_fe_clock $port]} {
    lappend fe_outputs $port
  } else {
    lappend core_outputs $port
  }
}

set_input_delay -clock core_clk -max $core_input_max $core_inputs
set_input_delay -clock core_clk -min $core_input_min $core_inputs
set_output_delay -clock core_clk -max $core_output_max $core_outputs
set_output_delay -clock core_clk -min $core_output_min $core_outputs

if {[llength $fe_port]} {
  set_input_delay -clock fe_clk -max $fe_input_max $fe_inputs
  set_input_delay -clock fe_clk -min $fe_input_min $fe_inputs
  set_output_delay -clock fe_clk -max $fe_output_max $fe_outputs
  set_output_delay -clock fe_clk -min $fe_output_min $fe_outputs
}

# A unit's reset reaches the logic of the other clock only at the
# asynchronous clear of a reset synchronizer, which retimes both of its
# edges, so no path from it into the other clock is timed. In the block the
# same paths start at the top's reset synchronizers and are held to the
# crossing bound.
if {[llength $fe_port]} {
  set_false_path -from [get_ports fe_rst_n] -to [get_clocks core_clk]
  foreach name {core_rst_n rst_n} {
    set port [get_ports -quiet $name]
    if {[llength $port]} {
      set_false_path -from $port -to [get_clocks fe_clk]
    }
  }
}

# The raw reset pin that gates the host's valid outputs and the time mark
# change with no relation to either clock. The first is synchronized for all
# other uses and the second before its first register, so no path from them
# is timed, as in the block constraints.
foreach name {rst_pin_n time_mark} {
  set port [get_ports -quiet $name]
  if {[llength $port]} {
    set_false_path -from $port
  }
}
