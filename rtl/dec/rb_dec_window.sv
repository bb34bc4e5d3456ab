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
    input  logic [      DEC_FRAME_NUM_W-1:0] frame,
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

  // per-stream pair phase, poor count, slip mark and saved row
  logic [STREAMS-1:0] phase_q;
  logic [STREAMS-1:0] slip_q;
  logic [STREAMS-1:0] saved_q;
  logic [STREAMS-1:0] wrap_q;
  logic [STREAMS-1:0][PoorW-1:0] poor_q;

  // window in progress
  logic [DEC_STREAM_W-1:0] stream_q;
  logic phase_now_q;
  logic zero_now_q;
  logic slipped_now_q;
  logic [PoorW-1:0] poor_now_q;
  logic wrap_now_q;

  // flags padded to the stream index range, so an index past the last stream reads zero
  logic [Depth-1:0] phase_padded;
  logic [Depth-1:0] slip_padded;
  logic [Depth-1:0] saved_padded;
  logic [Depth-1:0] wrap_padded;
  logic [Depth-1:0][PoorW-1:0] poor_padded;

  assign phase_padded = Depth'(phase_q);
  assign slip_padded  = Depth'(slip_q);
  assign saved_padded = Depth'(saved_q);
  assign wrap_padded  = Depth'(wrap_q);
  assign poor_padded  = (Depth * PoorW)'(poor_q);

  // Window 0 follows a flush, unless the stream's last decoded window was 65,535, when the
  // frame number has wrapped and the stream runs on.
  logic first_window;

  assign first_window = frame == '0 && !wrap_padded[stream];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_q <= '0;
      phase_now_q <= 1'b0;
      zero_now_q <= 1'b0;
      slipped_now_q <= 1'b0;
      poor_now_q <= '0;
      wrap_now_q <= 1'b0;
    end else if (load) begin
      wrap_now_q <= frame == '1;
      stream_q <= stream;
      phase_now_q <= !first_window && phase_padded[stream];
      zero_now_q <= first_window || slip_padded[stream] || !saved_padded[stream];
      slipped_now_q <= !first_window && slip_padded[stream];
      poor_now_q <= first_window ? '0 : poor_padded[stream];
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
      wrap_q  <= '0;
      poor_q  <= '0;
    end else if (finish) begin
      wrap_q[stream_q]  <= wrap_now_q;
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

  rb_ram_sp #(
      .DEPTH(Depth),
      .WIDTH(MetricsW)
  ) u_metrics (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (load ? stream : stream_q),
      .wdata(done_metrics),
      .rdata(metrics)
  );

endmodule
