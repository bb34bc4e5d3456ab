module tb_gate_xreset;

  import rb_pkg::*;

  localparam int unsigned ResetFeCycles = 16;
  localparam int unsigned WatchCoreCycles = 2000;

  // clocks: 81.84 MHz and 409.2 MHz with unrelated phases
  logic    fe_clk = 1'b0;
  logic    core_clk = 1'b0;
  realtime fe_half = 6.1095ns;
  realtime core_half = 1.2219ns;

  initial begin
    #(3217ps);
    forever #(fe_half) fe_clk = ~fe_clk;
  end

  initial begin
    #(811ps);
    forever #(core_half) core_clk = ~core_clk;
  end

  // inputs idle and known, outputs as the netlist drives them
  logic                   fe_rst_n = 1'b0;
  logic                   core_rst_n = 1'b0;
  logic                   time_mark = 1'b0;
  logic [            7:0] agc_l1_gain;
  logic [            7:0] agc_e5a_gain;
  logic [            7:0] agc_e5b_gain;
  logic                   pps_out;
  logic                   s_axil_awready;
  logic                   s_axil_wready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   s_axil_rvalid;
  logic [   AXI_ID_W-1:0] m_axi_awid;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic                   m_axi_awvalid;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [ BEAT_BYTES-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_wvalid;
  logic                   m_axi_bready;
  logic                   irq;

  rb_top_layout dut (
      .fe_clk        (fe_clk),
      .fe_rst_n      (fe_rst_n),
      .core_clk      (core_clk),
      .core_rst_n    (core_rst_n),
      .l1_valid      (1'b0),
      .l1_i          ('0),
      .l1_q          ('0),
      .e5_valid      (1'b0),
      .e5_i          ('0),
      .e5_q          ('0),
      .e5_sb         (1'b0),
      .agc_l1_gain   (agc_l1_gain),
      .agc_e5a_gain  (agc_e5a_gain),
      .agc_e5b_gain  (agc_e5b_gain),
      .pps_out       (pps_out),
      .time_mark     (time_mark),
      .s_axil_awaddr ('0),
      .s_axil_awprot ('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  ('0),
      .s_axil_wstrb  ('0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b0),
      .s_axil_araddr ('0),
      .s_axil_arprot ('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b0),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     ('0),
      .m_axi_bresp   ('0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .irq           (irq)
  );

  // control outputs
  logic [ 6:0] core_controls;
  logic [24:0] fe_controls;

  assign core_controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid
  };
  assign fe_controls = {agc_l1_gain, agc_e5a_gain, agc_e5b_gain, pps_out};

  int errors = 0;
  bit watching = 1'b0;

  // Outputs are sampled on the falling edge of their clock, after the
  // registers behind them have settled.
  always @(negedge core_clk) begin
    if (watching && $isunknown({core_controls, m_axi_bready, irq})) begin
      errors++;
      if (errors <= 10)
        $display(
            "xreset: core control outputs unknown at %0t: %b %b %b",
            $time,
            core_controls,
            m_axi_bready,
            irq
        );
    end
  end

  always @(negedge fe_clk) begin
    if (watching && $isunknown(fe_controls)) begin
      errors++;
      if (errors <= 10)
        $display("xreset: front-end control outputs unknown at %0t: %b", $time, fe_controls);
    end
  end

  // reset from unknown state, then watch the outputs
  initial begin
    repeat (ResetFeCycles) @(posedge fe_clk);
    fe_rst_n   <= 1'b1;
    core_rst_n <= 1'b1;

    // the reset synchronizers release each domain a few cycles later
    repeat (8) @(posedge fe_clk);
    watching = 1'b1;
    repeat (WatchCoreCycles) @(posedge core_clk);

    if (errors == 0) begin
      $display("xreset: every control output known for %0d core cycles after reset",
               WatchCoreCycles);
      $display("TEST PASSED");
    end else begin
      $error("xreset: %0d samples with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
