module rb_acq_fft_chk
  import rb_acq_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    advance,
    input cplx_t                   in_data,
    input fft_tag_t                in_tag,
    input logic     [FFT_LOG2-1:0] in_pos,
    input logic                    out_valid,
    input logic     [FFT_LOG2-1:0] out_pos,
    input cplx_t                   out_data,
    input fft_tag_t                out_tag
);

  fft_tag_t frame_in_tag;
  fft_tag_t frame_out_tag;
  logic out_started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_in_tag  <= '0;
      frame_out_tag <= '0;
      out_started   <= 1'b0;
    end else begin
      if (advance) frame_in_tag <= in_tag;
      if (out_valid) begin
        frame_out_tag <= out_tag;
        out_started   <= 1'b1;
      end
    end
  end

  a_in_pos_steps :
  assert property (@(posedge clk) disable iff (!rst_n) advance |=> in_pos == $past(in_pos) + 1'b1)
  else $error("fft: input position did not step with the advance");

  a_in_pos_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !advance |=> $stable(in_pos))
  else $error("fft: input position moved without an advance");

  a_in_frame_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && in_pos != '0 |-> in_tag == frame_in_tag)
  else $error("fft: input tag changed inside a frame");

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) advance && in_tag.live |-> !$isunknown(
      in_data
  ))
  else $error("fft: unknown sample in a live frame");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      out_data
  ) && out_tag.kind != FRAME_IDLE)
  else $error("fft: unknown or idle output marked valid");

  a_out_frame_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_started && out_pos != '0 |-> out_tag == frame_out_tag)
  else $error("fft: output tag changed inside a frame");

  a_out_after_advance :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(advance))
  else $error("fft: output without an advance");

endmodule
