module rb_acq_fft
  import rb_acq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    advance,
    input  cplx_t                   in_data,
    input  fft_tag_t                in_tag,
    output logic     [FFT_LOG2-1:0] in_pos,
    output logic                    out_valid,
    output logic     [FFT_LOG2-1:0] out_pos,
    output cplx_t                   out_data,
    output fft_tag_t                out_tag
);

  localparam logic [FFT_LOG2-1:0] OutFirstPos = FFT_LOG2'(FFT_POINTS - stage_latency(FFT_LOG2));

  logic [FFT_LOG2-1:0] in_pos_q;
  logic [FFT_LOG2-1:0] out_pos_q;
  logic advance_q;
  cplx_t stage_data[FFT_LOG2+1];
  fft_tag_t stage_tag[FFT_LOG2+1];
  cplx_t in_data_q;
  fft_tag_t in_tag_q;

  // input and output positions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pos_q  <= '0;
      out_pos_q <= OutFirstPos;
      advance_q <= 1'b0;
      in_tag_q  <= '0;
    end else begin
      advance_q <= advance;
      if (advance) begin
        in_pos_q  <= in_pos_q + 1'b1;
        out_pos_q <= out_pos_q + 1'b1;
        in_tag_q  <= in_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) in_data_q <= in_data;
  end

  assign stage_data[0] = in_data_q;
  assign stage_tag[0]  = in_tag_q;

  for (genvar stage = 0; stage < FFT_LOG2; stage++) begin : g_stage
    rb_acq_fft_stage #(
        .STAGE(stage)
    ) u_stage (
        .clk     (clk),
        .rst_n   (rst_n),
        .advance (advance),
        .in_data (stage_data[stage]),
        .in_tag  (stage_tag[stage]),
        .out_data(stage_data[stage+1]),
        .out_tag (stage_tag[stage+1])
    );
  end

  assign in_pos = in_pos_q;
  assign out_pos = out_pos_q;
  assign out_valid = advance_q && stage_tag[FFT_LOG2].live;
  assign out_data = stage_data[FFT_LOG2];
  assign out_tag = stage_tag[FFT_LOG2];

endmodule
