# clocks, in the picoseconds of the cell libraries
set core_period 2444
set fe_period 12219

create_clock -name core_clk -period $core_period [get_ports core_clk]
create_clock -name fe_clk -period $fe_period [get_ports fe_clk]

# Synthesis holds back 150 ps of the core period for what the layout adds
# (clock skew of the routed tree and wires over a die of the whole block).
# The layout of each unit is timed without it.
set_clock_uncertainty -setup 150 [get_clocks core_clk]

# The two clocks come from unrelated sources, so every path between them is
# held to one core period from its launch flop, without the latency of either
# clock, and to no minimum. A FIFO entry and a hold register are taken one
# core or destination period after their synchronized pointer or toggle shows
# them, and the follower of a core-led flush must see the cleared pointers
# within one core period of the release, so that skew is the bound.
foreach {from to} {core_clk fe_clk fe_clk core_clk} {
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
  set_min_delay 0 -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
}

# port budgets
set core_input_max [expr {0.30 * $core_period}]
set core_input_min [expr {0.05 * $core_period}]
set core_output_max [expr {0.30 * $core_period}]
set core_output_min [expr {-0.02 * $core_period}]
set fe_input_max [expr {0.30 * $fe_period}]
set fe_input_min [expr {0.05 * $fe_period}]
set fe_output_max [expr {0.30 * $fe_period}]
set fe_output_min [expr {-0.02 * $fe_period}]

# host bus ports and interrupt
set core_inputs [get_ports {
  s_axil_awaddr* s_axil_awprot* s_axil_awvalid s_axil_wdata* s_axil_wstrb* s_axil_wvalid
  s_axil_bready s_axil_araddr* s_axil_arprot* s_axil_arvalid s_axil_rready
  m_axi_awready m_axi_wready m_axi_bid* m_axi_bresp* m_axi_bvalid}]
set core_outputs [get_ports {
  s_axil_awready s_axil_wready s_axil_bresp* s_axil_bvalid s_axil_arready
  s_axil_rdata* s_axil_rresp* s_axil_rvalid
  m_axi_awid* m_axi_awaddr* m_axi_awlen* m_axi_awsize* m_axi_awburst* m_axi_awcache*
  m_axi_awprot* m_axi_awvalid m_axi_wdata* m_axi_wstrb* m_axi_wlast m_axi_wvalid m_axi_bready
  irq}]

set_input_delay -clock core_clk -max $core_input_max $core_inputs
set_input_delay -clock core_clk -min $core_input_min $core_inputs
set_output_delay -clock core_clk -max $core_output_max $core_outputs
set_output_delay -clock core_clk -min $core_output_min $core_outputs

# sample ports, gain words and pps
set fe_inputs [get_ports {l1_valid l1_i* l1_q* e5_valid e5_i* e5_q* e5_sb}]
set fe_outputs [get_ports {agc_l1_gain* agc_e5a_gain* agc_e5b_gain* pps_out}]

set_input_delay -clock fe_clk -max $fe_input_max $fe_inputs
set_input_delay -clock fe_clk -min $fe_input_min $fe_inputs
set_output_delay -clock fe_clk -max $fe_output_max $fe_outputs
set_output_delay -clock fe_clk -min $fe_output_min $fe_outputs

# asynchronous inputs
set_input_delay -clock core_clk -max $core_input_max [get_ports core_rst_n]
set_input_delay -clock core_clk -min $core_input_min [get_ports core_rst_n]
set_input_delay -clock fe_clk -max $fe_input_max [get_ports {fe_rst_n time_mark}]
set_input_delay -clock fe_clk -min $fe_input_min [get_ports {fe_rst_n time_mark}]

# The reset pins and the time mark change with no relation to either clock
# and are synchronized before use, so no path from them is timed. The delays
# above describe the driver only.
set_false_path -from [get_ports {core_rst_n fe_rst_n time_mark}]
