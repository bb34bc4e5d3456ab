module rb_host
  import rb_pkg::*;
#(
    parameter int unsigned L1_CHANNELS   = 48,
    parameter int unsigned E5_CHANNELS   = 32,
    parameter int unsigned LANES         = 8,
    parameter int unsigned RECORD_INPUTS = 1,
    parameter int unsigned FIFO_BEATS    = 256,
    parameter int unsigned OUTSTANDING   = 4
) (
    input logic clk,
    input logic rst_n,
    input logic rst_pin_n,

    // AXI4-Lite slave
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

    // AXI4 write master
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

    // unit partners
    rb_ctl_if.host         ctl,
    rb_chan_status_if.host chan_status,
    rb_mem_wr_if.host      mem_wr,
    rb_record_if.sink      records    [RECORD_INPUTS],
    rb_reg_if.host         unit_reg   [  N_REG_UNITS],

    // global inputs and outputs
    input  logic                                        e5_active,
    input  logic                                        snapshot_active,
    input  logic     [EVENT_COUNT_W-1:0]                late_count,
    input  logic     [EVENT_COUNT_W-1:0]                overrun_count,
    input  logic                                        fe_configured,
    input  e5_mode_t                                    fe_e5_mode,
    input  logic     [EVENT_COUNT_W-1:0]                l1_drop_count,
    input  logic     [EVENT_COUNT_W-1:0]                e5_drop_count,
    input  logic     [    N_STREAMS-1:0][ SCOUNT_W-1:0] stream_written,
    input  logic     [    N_STREAMS-1:0][   TICK_W-1:0] stream_origin,
    input  logic     [    N_STREAMS-1:0]                stream_running,
    input  logic     [        N_IRQ-1:0]                irq_event,
    output logic                                        enable,
    output e5_mode_t                                    e5_mode,
    output logic                                        e5_mode_change,
    output logic     [    N_STREAMS-1:0][IF_RATE_W-1:0] if_rate,
    output logic                                        irq,

    // committed loop settings
    output logic [L1_CHANNELS+E5_CHANNELS-1:0] chan_four_quad
);

  localparam int unsigned IndexW = 28;

  // protection bits unused
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  logic      [N_HOST_RINGS-1:0]                       ring_enable;
  logic      [N_HOST_RINGS-1:0][      AXI_ADDR_W-1:0] ring_base;
  logic      [N_HOST_RINGS-1:0][RING_SIZE_LOG2_W-1:0] ring_size_log2;
  logic      [N_HOST_RINGS-1:0][          IndexW-1:0] ring_rd_index;
  logic      [N_HOST_RINGS-1:0]                       ring_cfg_reset;
  logic      [N_HOST_RINGS-1:0]                       ring_rearm;
  logic      [N_HOST_RINGS-1:0][          IndexW-1:0] ring_wr_index;
  logic      [N_HOST_RINGS-1:0]                       ring_stopped;
  axi_resp_t [N_HOST_RINGS-1:0]                       ring_stop_resp;
  logic      [N_HOST_RINGS-1:0]                       ring_busy;
  logic      [N_HOST_RINGS-1:0][   EVENT_COUNT_W-1:0] ring_drop_count;
  logic      [N_HOST_RINGS-1:0][   EVENT_COUNT_W-1:0] ring_record_count;
  logic      [N_HOST_RINGS-1:0]                       ring_advance;
  logic      [N_HOST_RINGS-1:0]                       ring_drop;
  logic      [N_HOST_RINGS-1:0]                       ring_error;

  // AXI valid outputs
  // the valids are also cleared by the unsynchronized reset pin, because AXI wants them low from
  // the first clock edge at which the interconnect sees reset, and the synchronized reset arrives
  // a few cycles later. The registers behind them are held in reset until after the pin rises,
  // so the release is synchronous.
  logic                                               bvalid;
  logic                                               rvalid;
  logic                                               awvalid;
  logic                                               wvalid;

  assign s_axil_bvalid = bvalid && rst_pin_n;
  assign s_axil_rvalid = rvalid && rst_pin_n;
  assign m_axi_awvalid = awvalid && rst_pin_n;
  assign m_axi_wvalid  = wvalid && rst_pin_n;

  // unit register bus, padded to every code of the select, so that no read passes the array's end
  localparam int unsigned UnitSlots = 1 << $bits(reg_unit_t);

  logic                                       unit_req_valid;
  reg_unit_t                                  unit_sel;
  logic                                       unit_req_write;
  logic      [REG_ADDR_W-1:0]                 unit_req_addr;
  logic      [REG_DATA_W-1:0]                 unit_req_wdata;
  logic      [REG_STRB_W-1:0]                 unit_req_wstrb;
  logic      [ UnitSlots-1:0]                 unit_ready;
  logic      [ UnitSlots-1:0]                 unit_resp_valid;
  logic      [ UnitSlots-1:0]                 unit_resp_err;
  logic      [ UnitSlots-1:0][REG_DATA_W-1:0] unit_resp_rdata;

  assign unit_ready[UnitSlots-1:N_REG_UNITS] = '0;
  assign unit_resp_valid[UnitSlots-1:N_REG_UNITS] = '0;
  assign unit_resp_err[UnitSlots-1:N_REG_UNITS] = '0;
  assign unit_resp_rdata[UnitSlots-1:N_REG_UNITS] = '0;

  for (genvar unit = 0; unit < N_REG_UNITS; unit++) begin : g_unit
    assign unit_reg[unit].req_valid = unit_req_valid && unit_sel == reg_unit_t'(unit);
    assign unit_reg[unit].req_write = unit_req_write;
    assign unit_reg[unit].req_addr = unit_req_addr;
    assign unit_reg[unit].req_wdata = unit_req_wdata;
    assign unit_reg[unit].req_wstrb = unit_req_wstrb;
    assign unit_ready[unit] = unit_reg[unit].req_ready;
    assign unit_resp_valid[unit] = unit_reg[unit].resp_valid;
    assign unit_resp_err[unit] = unit_reg[unit].resp_err;
    assign unit_resp_rdata[unit] = unit_reg[unit].resp_rdata;
  end

  rb_host_regs #(
      .L1_CHANNELS  (L1_CHANNELS),
      .E5_CHANNELS  (E5_CHANNELS),
      .LANES        (LANES),
      .RECORD_INPUTS(RECORD_INPUTS),
      .INDEX_W      (IndexW)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (rvalid),
      .s_axil_rready    (s_axil_rready),
      .ctl              (ctl),
      .chan_status      (chan_status),
      .mem_wr           (mem_wr),
      .unit_req_valid   (unit_req_valid),
      .unit_sel         (unit_sel),
      .unit_req_write   (unit_req_write),
      .unit_req_addr    (unit_req_addr),
      .unit_req_wdata   (unit_req_wdata),
      .unit_req_wstrb   (unit_req_wstrb),
      .unit_req_ready   (unit_ready[unit_sel]),
      .unit_resp_valid  (unit_resp_valid[unit_sel]),
      .unit_resp_err    (unit_resp_err[unit_sel]),
      .unit_resp_rdata  (unit_resp_rdata[unit_sel]),
      .e5_active        (e5_active),
      .snapshot_active  (snapshot_active),
      .late_count       (late_count),
      .overrun_count    (overrun_count),
      .fe_configured    (fe_configured),
      .fe_e5_mode       (fe_e5_mode),
      .l1_drop_count    (l1_drop_count),
      .e5_drop_count    (e5_drop_count),
      .stream_written   (stream_written),
      .stream_origin    (stream_origin),
      .stream_running   (stream_running),
      .irq_event        (irq_event),
      .enable           (enable),
      .e5_mode          (e5_mode),
      .e5_mode_change   (e5_mode_change),
      .if_rate          (if_rate),
      .irq              (irq),
      .ring_enable      (ring_enable),
      .ring_base        (ring_base),
      .ring_size_log2   (ring_size_log2),
      .ring_rd_index    (ring_rd_index),
      .ring_cfg_reset   (ring_cfg_reset),
      .ring_rearm       (ring_rearm),
      .ring_wr_index    (ring_wr_index),
      .ring_stopped     (ring_stopped),
      .ring_stop_resp   (ring_stop_resp),
      .ring_busy        (ring_busy),
      .ring_drop_count  (ring_drop_count),
      .ring_record_count(ring_record_count),
      .ring_advance     (ring_advance),
      .ring_drop        (ring_drop),
      .ring_error       (ring_error),
      .chan_four_quad   (chan_four_quad)
  );

  rb_host_dma #(
      .RECORD_INPUTS(RECORD_INPUTS),
      .FIFO_BEATS   (FIFO_BEATS),
      .OUTSTANDING  (OUTSTANDING),
      .INDEX_W      (IndexW)
  ) u_dma (
      .clk              (clk),
      .rst_n            (rst_n),
      .records          (records),
      .ring_enable      (ring_enable),
      .ring_base        (ring_base),
      .ring_size_log2   (ring_size_log2),
      .ring_rd_index    (ring_rd_index),
      .ring_cfg_reset   (ring_cfg_reset),
      .ring_rearm       (ring_rearm),
      .ring_wr_index    (ring_wr_index),
      .ring_stopped     (ring_stopped),
      .ring_stop_resp   (ring_stop_resp),
      .ring_busy        (ring_busy),
      .ring_drop_count  (ring_drop_count),
      .ring_record_count(ring_record_count),
      .ring_advance     (ring_advance),
      .ring_drop        (ring_drop),
      .ring_error       (ring_error),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

endmodule
