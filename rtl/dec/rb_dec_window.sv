module rb_dec_window
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    parameter int unsigned STREAMS = 112
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             load,
    input  logic [         DEC_STREAM_W-1:0] stream,
    input  logic                             first,
    output logic                             phase,
    output logic                             zero,
    output logic                             slipped,
    output logic [VIT_STATES*VIT_SAVE_W-1:0] metrics,
    input  logic                             finish,
    input  logic [           VIT_COST_W-1:0] cost,
    input  logic [VIT_STATES*VIT_SAVE_W-1:0] done_metrics,
    input  logic                             track,
    input  logic [                     11:0] slip_cost,
    input  logic [                      3:0] slip_windows,
    output logic                             ev_slip
);

  localparam int unsigned MetricsW = VIT_STATES * VIT_SAVE_W;
  localparam int unsigned Depth = 1 << DEC_STREAM_W;
  localparam int unsigned PoorW = 4;
  // saved rows padded to two 256-bit macro columns, 64 rows deep in a build of up to 64 streams
  localparam int unsigned RamDepth = STREAMS <= 64 ? 64 : Depth;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned RamW = 512;

  // per-stream pair phase, poor count, slip mark and saved row, padded to the stream index
  // range so that an index past the last stream reads zero
  logic [Depth-1:0] phase_q;
  logic [Depth-1:0] slip_q;
  logic [Depth-1:0] saved_q;
  logic [Depth-1:0][PoorW-1:0] poor_q;

  // window in progress
  logic [DEC_STREAM_W-1:0] stream_q;
  logic phase_now_q;
  logic zero_now_q;
  logic slipped_now_q;
  logic [PoorW-1:0] poor_now_q;

  // the first window copied since the stream's flush starts afresh, also when earlier
  // windows of the run were dropped
  logic first_window;

  assign first_window = first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_q <= '0;
      phase_now_q <= 1'b0;
      zero_now_q <= 1'b0;
      slipped_now_q <= 1'b0;
      poor_now_q <= '0;
    end else if (load) begin
      stream_q <= stream;
      phase_now_q <= !first_window && phase_q[stream];
      zero_now_q <= first_window || slip_q[stream] || !saved_q[stream];
      slipped_now_q <= !first_window && slip_q[stream];
      poor_now_q <= first_window ? '0 : poor_q[stream];
    end
  end

  assign phase = phase_now_q;
  assign zero = zero_now_q;
  assign slipped = slipped_now_q;

  // slip rule
  logic poor;
  logic [PoorW-1:0] poor_count;
  logic slip;

  assign poor = cost > VIT_COST_W'(slip_cost);
  assign poor_count = !poor ? '0 : poor_now_q == '1 ? poor_now_q : poor_now_q + 1'b1;
  assign slip = track && poor && slip_windows != '0 && poor_count >= slip_windows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      slip_q  <= '0;
      saved_q <= '0;
      poor_q  <= '0;
    end else if (finish) begin
      phase_q[stream_q] <= phase_now_q ^ slip;
      slip_q[stream_q]  <= slip;
      saved_q[stream_q] <= !slip;
      poor_q[stream_q]  <= slip ? '0 : poor_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ev_slip <= 1'b0;
    else ev_slip <= finish && slip;
  end

  // saved metrics; a slipped stream restarts from zero, so its row is not written, and a
  // row is read only once written since reset, so the RAM needs no clearing
  logic ram_en;
  logic ram_we;

  assign ram_en = load || (finish && !slip);
  assign ram_we = !load;

  // verilator lint_off UNUSEDSIGNAL
  // the padding above the saved row is never read
  logic [RamW-1:0] ram_rdata;
  // verilator lint_on UNUSEDSIGNAL

  rb_ram_sp #(
      .DEPTH(RamDepth),
      .WIDTH(RamW)
  ) u_metrics (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (RamAddrW'(load ? stream : stream_q)),
      .wdata(RamW'(done_metrics)),
      .rdata(ram_rdata)
  );

  assign metrics = ram_rdata[MetricsW-1:0];

endmodule
