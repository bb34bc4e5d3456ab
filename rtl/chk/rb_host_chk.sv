module rb_host_chk
  import rb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_pin_n,

    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic                   s_axil_arready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,

    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bready,

    input logic                 ctl_req_valid,
    input logic                 ctl_req_ready,
    input ctl_op_t              ctl_req_op,
    input logic      [CH_W-1:0] ctl_req_ch,
    input chan_cfg_t            ctl_req_cfg,
    input start_t               ctl_req_start,

    input logic                          mem_valid,
    input logic                          mem_ready,
    input mem_target_t                   mem_target,
    input logic        [           11:0] mem_addr,
    input logic        [CODE_WORD_W-1:0] mem_data,

    input logic                       unit_req_valid,
    input logic                       unit_req_ready,
    input reg_unit_t                  unit_sel,
    input logic                       unit_req_write,
    input logic      [REG_ADDR_W-1:0] unit_req_addr,
    input logic      [          31:0] unit_req_wdata,
    input logic      [           3:0] unit_req_wstrb,
    input logic                       unit_resp_valid
);

  // ports closed in reset
  // the ready outputs are gated with rst_n itself, and the valid outputs come from reset registers,
  // so they fall one cycle after the first reset edge
  a_slave_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_slave_resp_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid);

  // valids low at every edge at which the reset pin is low, before the synchronized reset follows
  a_valid_idle_at_pin :
  assert property (@(posedge clk)
      !rst_pin_n |-> !s_axil_bvalid && !s_axil_rvalid && !m_axi_awvalid && !m_axi_wvalid);

  a_master_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_bready);

  a_master_valid_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid);

  // slave responses held until taken, or until the reset pin clears them
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_pin_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_pin_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  // master requests held until taken, or until the reset pin clears them
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_pin_n)
      m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_pin_n)
      m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  // burst shape
  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < 8'(AXI_MAX_BEATS));

  a_burst_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |->
      {1'b0, m_axi_awaddr[11:0]} + {1'b0, m_axi_awlen, 4'h0} + 13'd16 <= 13'd4096);

  a_burst_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[3:0] == 4'h0);

  a_burst_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid < AXI_ID_W'(N_HOST_RINGS));

  // channel commands
  a_ctl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_req_valid && !ctl_req_ready |=>
      ctl_req_valid && $stable(
      ctl_req_op
  ) && $stable(
      ctl_req_ch
  ) && $stable(
      ctl_req_cfg
  ) && $stable(
      ctl_req_start
  ));

  // staged memory words
  a_mem_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_valid && !mem_ready |=>
      mem_valid && $stable(
      mem_target
  ) && $stable(
      mem_addr
  ) && $stable(
      mem_data
  ));

  // unit register bus: one access at a time, answered after it was taken
  logic unit_outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) unit_outstanding_q <= 1'b0;
    else if (unit_req_valid && unit_req_ready) unit_outstanding_q <= 1'b1;
    else if (unit_resp_valid) unit_outstanding_q <= 1'b0;
  end

  a_unit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_req_valid && !unit_req_ready |=>
      unit_req_valid && $stable(
      unit_sel
  ) && $stable(
      unit_req_write
  ) && $stable(
      unit_req_addr
  ) && $stable(
      unit_req_wdata
  ) && $stable(
      unit_req_wstrb
  ));

  a_unit_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) unit_outstanding_q |-> !unit_req_valid);

  a_unit_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) unit_resp_valid |-> unit_outstanding_q);

  a_unit_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_req_valid |-> unit_sel < reg_unit_t'(N_REG_UNITS));

  a_unit_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !unit_req_valid);

  a_mem_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_valid |-> mem_target != mem_target_t'(2'd3));

endmodule
