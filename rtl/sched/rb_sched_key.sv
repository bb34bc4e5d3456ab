module rb_sched_key
  import rb_pkg::*;
#(
    parameter logic [N_STREAMS-1:0][MARGIN_W-1:0] MARGIN = '0
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  logic    [     CH_W-1:0]                in_ch,
    // verilator lint_off UNUSEDSIGNAL
    // keys are taken modulo 2^32 ticks, so high chunk bits drop out
    input  logic    [  CHUNK_W-1:0]                in_chunk,
    // verilator lint_on UNUSEDSIGNAL
    input  stream_t                                in_stream,
    input  logic    [N_STREAMS-1:0][TICK_LO_W-1:0] origin,
    output logic                                   out_valid,
    output logic    [     CH_W-1:0]                out_ch,
    output logic    [TICK_LO_W-1:0]                out_key
);

  logic                 stage_valid;
  logic [     CH_W-1:0] stage_ch;
  logic [TICK_LO_W-1:0] stage_samples;
  logic [TICK_LO_W-1:0] stage_origin;
  logic                 stage_two_ticks;
  logic [TICK_LO_W-1:0] stage_ticks;

  // dispatch point
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= in_valid;
    end
    stage_ch <= in_ch;
    stage_samples   <= {in_chunk[TICK_LO_W-CHUNK_LOG2-1:0], CHUNK_LOG2'(0)} + TICK_LO_W'(MARGIN[in_stream]);
    stage_origin <= origin[in_stream];
    stage_two_ticks <= in_stream != STREAM_E5;
  end

  // ticks from origin
  assign stage_ticks = stage_two_ticks ? {stage_samples[TICK_LO_W-2:0], 1'b0} : stage_samples;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid;
    end
    out_ch  <= stage_ch;
    out_key <= stage_origin + stage_ticks;
  end

endmodule
