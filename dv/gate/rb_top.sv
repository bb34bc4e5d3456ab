module rb_top
  import rb_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32
) (
    input logic fe_clk,
    input logic fe_rst_n,
    input logic core_clk,
    input logic core_rst_n,

    // sample ports
    input logic                l1_valid,
    input logic [SAMPLE_W-1:0] l1_i,
    input logic [SAMPLE_W-1:0] l1_q,
    input logic                e5_valid,
    input logic [SAMPLE_W-1:0] e5_i,
    input logic [SAMPLE_W-1:0] e5_q,
    input logic                e5_sb,

    // front-end outputs and time
    output logic [7:0] agc_l1_gain,
    output logic [7:0] agc_e5a_gain,
    output logic [7:0] agc_e5b_gain,
    output logic       pps_out,
    input  logic       time_mark,

    // AXI4-Lite slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // AXI4 write master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [BEAT_BYTES-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    output logic irq
);

  // The netlist holds the layout build alone, so the testbench must ask for
  // exactly its sizes.
  if (LANES != 2 || L1_CHANNELS != 4 || E5_CHANNELS != 4) begin : g_size_check
    $fatal(1, "rb_top: the gate-level netlist is the 2-lane, 4 + 4 channel build");
  end

  rb_top_layout u_layout (.*);

endmodule
