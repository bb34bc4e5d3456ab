module rb_top_layout
  import rb_pkg::*;
(
    input logic fe_clk,
    input logic fe_rst_n,
    input logic core_clk,
    input logic core_rst_n,

    input logic                l1_valid,
    input logic [SAMPLE_W-1:0] l1_i,
    input logic [SAMPLE_W-1:0] l1_q,
    input logic                e5_valid,
    input logic [SAMPLE_W-1:0] e5_i,
    input logic [SAMPLE_W-1:0] e5_q,
    input logic                e5_sb,

    output logic [rb_intake_pkg::GAIN_W-1:0] agc_l1_gain,
    output logic [rb_intake_pkg::GAIN_W-1:0] agc_e5a_gain,
    output logic [rb_intake_pkg::GAIN_W-1:0] agc_e5b_gain,
    output logic                             pps_out,
    input  logic                             time_mark,

    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [ AXI_PROT_W-1:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [ AXI_RESP_W-1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [ AXI_PROT_W-1:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [ AXI_RESP_W-1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic [   AXI_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic [AXI_CACHE_W-1:0] m_axi_awcache,
    output logic [ AXI_PROT_W-1:0] m_axi_awprot,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ BEAT_BYTES-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    input  logic [   AXI_ID_W-1:0] m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,

    output logic irq
);

  rb_top #(
      .LANES        (2),
      .L1_CHANNELS  (4),
      .E5_CHANNELS  (4),
      .DEC_MEM_WORDS(256),
      .DEC_JOBS     (16)
  ) u_top (
      .*
  );

endmodule
