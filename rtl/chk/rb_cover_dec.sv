module rb_cover_dec
  import rb_pkg::*;
#(
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32,
    parameter int unsigned STREAM_W = 7
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               link_valid,
    input logic                               link_flush,
    input logic [                   CH_W-1:0] link_ch,
    input logic                               commit_valid,
    input logic [               STREAM_W-1:0] commit_stream,
    input logic                               job_take,
    input logic [               STREAM_W-1:0] job_stream,
    input logic                               job_inverted,
    input logic                               job_pattern,
    input logic                               job_abort,
    input logic                               job_copied,
    input logic                               confirm_fail,
    input logic                               ev_lost,
    input logic                               ev_drop,
    input logic                               ev_fail,
    input logic                               ev_slip,
    input logic                               record_fire,
    input logic                               record_last,
    input logic                               record_continuous,
    input logic                               record_codeword,
    input logic                               record_mask_split,
    input logic [                        1:0] record_kind,
    input logic                               gf_done,
    input logic                               gf_syndrome_zero,
    input logic [rb_dec_pkg::LDPC_ITER_W-1:0] gf_iterations,
    input logic [rb_dec_pkg::LDPC_ITER_W-1:0] gf_iter_limit
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam logic [1:0] KindGf = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the stream of the job in copy
  logic in_copy_q;
  logic [STREAM_W-1:0] copy_stream_q;
  logic [CH_W-1:0] copy_ch;
  logic flush_in_copy;

  always_ff @(posedge clk) begin
    if (!rst_n) in_copy_q <= 1'b0;
    else if (job_take) in_copy_q <= 1'b1;
    else if (job_abort || job_copied) in_copy_q <= 1'b0;
    if (job_take) copy_stream_q <= job_stream;
  end

  assign copy_ch = copy_stream_q < STREAM_W'(Channels) ? CH_W'(copy_stream_q)
      : CH_W'(copy_stream_q - STREAM_W'(Channels) + STREAM_W'(L1_CHANNELS));
  assign flush_in_copy = in_copy_q && (commit_valid && commit_stream == copy_stream_q
      || link_valid && link_flush && link_ch == copy_ch);

  // record beats, the header first and the part fields next
  logic [3:0] beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_q <= '0;
    else if (record_fire) beat_q <= record_last ? '0 : beat_q + 1'b1;
  end

  // kinds of this record and the one before
  logic [1:0] kind_q;
  logic [1:0] previous_kind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_q <= '0;
      previous_kind_q <= '0;
    end else if (record_fire && beat_q == '0) begin
      kind_q <= record_kind;
      previous_kind_q <= kind_q;
    end
  end

  // alignment
  c_dec_aligned_by_pattern :
  cover property (job_take && job_pattern && !job_inverted);
  c_dec_inverted_frame :
  cover property (job_take && job_inverted);
  c_dec_confirm_failed :
  cover property (confirm_fail);
  c_dec_alignment_lost :
  cover property (ev_lost);

  // drops and flushes
  c_dec_overrun_drop :
  cover property (ev_drop);
  c_dec_flush_in_copy :
  cover property (flush_in_copy);

  // decoding
  c_dec_ldpc_fail :
  cover property (ev_fail);
  c_dec_slip :
  cover property (ev_slip);
  c_dec_mask_split_second :
  cover property (record_fire && beat_q == 4'd1 && record_codeword && record_mask_split);
  c_dec_continuous_window :
  cover property (record_fire && beat_q == '0 && record_continuous);

  // GF(64) codewords
  c_dec_gf_zero_syndrome :
  cover property (gf_done && gf_syndrome_zero);
  c_dec_gf_fail_at_limit :
  cover property (gf_done && !gf_syndrome_zero && gf_iterations == gf_iter_limit);
  c_dec_gf_mask_split_pair :
  cover property (record_fire && beat_q == 4'd1 && record_codeword && record_mask_split
                  && kind_q == KindGf && previous_kind_q == KindGf);

endmodule
