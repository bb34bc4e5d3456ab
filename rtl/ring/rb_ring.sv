module rb_ring
  import rb_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input logic clk,
    input logic rst_n,

    rb_group_if.sink l1_group,
    rb_group_if.sink e5_group,

    rb_ring_rd_if.server lane_rd[LANES],
    rb_ring_rd_if.server snap_rd,

    rb_ring_status_if.ring status,

    output logic [EVENT_COUNT_W-1:0] overrun_count,
    output logic                     irq_overrun
);

  localparam int unsigned Ports = LANES + 1;
  localparam int unsigned SnapPort = LANES;
  localparam int unsigned Macros = 2 * N_BANDS;
  localparam int unsigned MacroAddrWidth = RING_ADDR_W - 1;
  localparam int unsigned HitsWidth = $clog2(Ports + 1);
  localparam int unsigned ChunkWordsLog2 = CHUNK_LOG2 - WORD_SAMPLES_LOG2;

  // port signals
  logic [Ports-1:0] req_valid;
  logic [Ports-1:0] req_ready;
  stream_t [Ports-1:0] req_stream;
  logic [Ports-1:0][WPOS_W-1:0] req_wpos;
  logic [Ports-1:0] head_valid;
  logic [RING_MACRO_W-1:0] head_macro[Ports];
  logic [MacroAddrWidth-1:0] head_addr[Ports];
  stream_t head_stream[Ports];
  logic [WPOS_W-1:0] head_wpos[Ports];
  logic [Ports-1:0] head_pop;
  logic [Ports-1:0] resp_valid_q;
  logic [RING_WORD_W-1:0] resp_data_q[Ports];
  logic [Ports-1:0] resp_overrun_q;

  // writer signals
  logic [N_BANDS-1:0] write_valid;
  logic [N_BANDS-1:0] write_odd;
  logic [N_BANDS-1:0][MacroAddrWidth-1:0] write_addr;
  logic [N_BANDS-1:0][RING_WORD_W-1:0] write_data;
  logic [N_STREAMS-1:0][WPOS_W-1:0] words;
  logic [N_STREAMS-1:0][WPOS_W-1:0] low;

  // macro signals
  logic [Macros-1:0] write_busy;
  logic [Macros-1:0][Ports-1:0] grant;
  logic [Macros-1:0] macro_en;
  logic [MacroAddrWidth-1:0] macro_addr[Macros];
  logic [RING_WORD_W-1:0] macro_rdata[Macros];
  logic [Ports-1:0] access_port_q[Macros];
  stream_t access_stream_q[Macros];
  logic [WPOS_W-1:0] access_wpos_q[Macros];
  logic [Macros-1:0] word_ok;

  logic [HitsWidth-1:0] overrun_hits_q;
  logic overrun_any_q;

  // port adapters
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_if
    assign req_valid[lane] = lane_rd[lane].req_valid;
    assign req_stream[lane] = lane_rd[lane].req_stream;
    assign req_wpos[lane] = lane_rd[lane].req_wpos;
    assign lane_rd[lane].req_ready = req_ready[lane];
    assign lane_rd[lane].resp_valid = resp_valid_q[lane];
    assign lane_rd[lane].resp_data = resp_data_q[lane];
    assign lane_rd[lane].resp_overrun = resp_overrun_q[lane];
  end

  assign req_valid[SnapPort] = snap_rd.req_valid;
  assign req_stream[SnapPort] = snap_rd.req_stream;
  assign req_wpos[SnapPort] = snap_rd.req_wpos;
  assign snap_rd.req_ready = req_ready[SnapPort];
  assign snap_rd.resp_valid = resp_valid_q[SnapPort];
  assign snap_rd.resp_data = resp_data_q[SnapPort];
  assign snap_rd.resp_overrun = resp_overrun_q[SnapPort];

  // request queues
  for (genvar port = 0; port < Ports; port++) begin : g_port
    rb_ring_port u_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_valid  (req_valid[port]),
        .req_ready  (req_ready[port]),
        .req_stream (req_stream[port]),
        .req_wpos   (req_wpos[port]),
        .head_valid (head_valid[port]),
        .head_macro (head_macro[port]),
        .head_addr  (head_addr[port]),
        .head_stream(head_stream[port]),
        .head_wpos  (head_wpos[port]),
        .head_pop   (head_pop[port])
    );
  end

  // writer
  assign l1_group.ready = rst_n;
  assign e5_group.ready = rst_n;

  rb_ring_writer u_writer (
      .clk        (clk),
      .rst_n      (rst_n),
      .l1_valid   (l1_group.valid && rst_n),
      .l1_group   (l1_group.group),
      .e5_valid   (e5_group.valid && rst_n),
      .e5_group   (e5_group.group),
      .write_valid(write_valid),
      .write_odd  (write_odd),
      .write_addr (write_addr),
      .write_data (write_data),
      .words      (words),
      .low        (low),
      .origin     (status.origin),
      .running    (status.running),
      .restart    (status.restart),
      .e5_mode    (status.e5_mode)
  );

  always_comb begin
    for (int stream = 0; stream < int'(N_STREAMS); stream++) begin
      status.written[stream] = {words[stream], WORD_SAMPLES_LOG2'(0)};
    end
  end

  // access stage
  for (genvar macro = 0; macro < Macros; macro++) begin : g_macro
    localparam int unsigned Band = macro / 2;
    logic [LANES-1:0] lane_req;
    logic [LANES-1:0] lane_grant;
    logic snap_grant;

    assign write_busy[macro] = write_valid[Band] && write_odd[Band] == macro[0];

    for (genvar lane = 0; lane < LANES; lane++) begin : g_req
      assign lane_req[lane] = head_valid[lane] && head_macro[lane] == RING_MACRO_W'(macro);
    end

    rb_ring_arb #(
        .LANES(LANES)
    ) u_arb (
        .clk       (clk),
        .rst_n     (rst_n),
        .write_busy(write_busy[macro]),
        .lane_req  (lane_req),
        .snap_req  (head_valid[SnapPort] && head_macro[SnapPort] == RING_MACRO_W'(macro)),
        .lane_grant(lane_grant),
        .snap_grant(snap_grant)
    );

    assign grant[macro] = {snap_grant, lane_grant};
    assign macro_en[macro] = rst_n && (write_busy[macro] || |grant[macro]);

    always_comb begin
      macro_addr[macro] = write_addr[Band];
      for (int port = 0; port < int'(Ports); port++) begin
        if (grant[macro][port]) macro_addr[macro] = head_addr[port];
      end
    end

    rb_ram_sp #(
        .DEPTH(RING_MACRO_DEPTH),
        .WIDTH(RING_WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (macro_en[macro]),
        .we   (write_busy[macro]),
        .addr (macro_addr[macro]),
        .wdata(write_data[Band]),
        .rdata(macro_rdata[macro])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        access_port_q[macro] <= '0;
      end else begin
        access_port_q[macro] <= grant[macro];
      end
    end

    always_ff @(posedge clk) begin
      for (int port = 0; port < int'(Ports); port++) begin
        if (grant[macro][port]) begin
          access_stream_q[macro] <= head_stream[port];
          access_wpos_q[macro]   <= head_wpos[port];
        end
      end
    end

    // judge stage
    assign word_ok[macro] = |words[access_stream_q[macro]][WPOS_W-1:ChunkWordsLog2] &&
        access_wpos_q[macro] >= low[access_stream_q[macro]] &&
        access_wpos_q[macro] < words[access_stream_q[macro]];
  end

  always_comb begin
    head_pop = '0;
    for (int macro = 0; macro < int'(Macros); macro++) head_pop = head_pop | grant[macro];
  end

  // responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q   <= '0;
      resp_overrun_q <= '0;
    end else begin
      for (int port = 0; port < int'(Ports); port++) begin
        resp_valid_q[port]   <= 1'b0;
        resp_overrun_q[port] <= 1'b0;
        for (int macro = 0; macro < int'(Macros); macro++) begin
          if (access_port_q[macro][port]) begin
            resp_valid_q[port]   <= 1'b1;
            resp_overrun_q[port] <= !word_ok[macro];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < int'(Ports); port++) begin
      resp_data_q[port] <= '0;
      for (int macro = 0; macro < int'(Macros); macro++) begin
        if (access_port_q[macro][port] && word_ok[macro]) begin
          resp_data_q[port] <= macro_rdata[macro];
        end
      end
    end
  end

  // overrun count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_hits_q <= '0;
      overrun_any_q  <= 1'b0;
      overrun_count  <= '0;
      irq_overrun    <= 1'b0;
    end else begin
      overrun_hits_q <= HitsWidth'($countones(resp_overrun_q));
      overrun_any_q  <= |resp_overrun_q;
      overrun_count  <= overrun_count + EVENT_COUNT_W'(overrun_hits_q);
      irq_overrun    <= overrun_any_q;
    end
  end

endmodule
