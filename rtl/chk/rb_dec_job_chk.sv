module rb_dec_job_chk
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    parameter int unsigned CHANNELS = 80
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            job_valid,
    input logic                            job_ready,
    input dec_job_t                        job,
    input logic                            job_abort,
    input logic                            job_copied,
    input logic                            copying,
    input logic                            vit_start_valid,
    input logic                            vit_start_ready,
    input logic      [     VIT_STEP_W-1:0] vit_start_steps,
    input logic      [ DEC_BUF_ADDR_W-1:0] vit_start_base,
    input logic                            vit_done_valid,
    input logic                            vit_running,
    input logic                            vit_buf_rd_en,
    input logic                            vit_bit_valid,
    input logic      [DEC_PART_BITS_W-1:0] vit_bit_addr,
    input logic                            ldpc_start_valid,
    input logic                            ldpc_start_ready,
    input logic      [ DEC_BUF_ADDR_W-1:0] ldpc_start_base,
    input logic                            ldpc_done_valid,
    input logic                            ldpc_running,
    input logic                            ldpc_buf_rd_en,
    input logic                            ldpc_bit_valid,
    input logic      [DEC_PART_BITS_W-1:0] ldpc_bit_addr,
    input logic                            gf_start_valid,
    input logic                            gf_start_ready,
    input dec_code_t                       gf_start_code,
    input logic      [ DEC_BUF_ADDR_W-1:0] gf_start_base,
    input logic                            gf_done_valid,
    input logic                            gf_running,
    input logic                            gf_buf_rd_en,
    input logic                            gf_bit_valid,
    input logic      [DEC_PART_BITS_W-1:0] gf_bit_addr,
    input logic      [DEC_PART_BITS_W-1:0] part_bits,
    input logic                            record_valid,
    input logic                            record_ready,
    input logic                            record_last,
    input ring_id_t                        record_ring,
    input logic      [         BEAT_W-1:0] record_data
);

  localparam int unsigned StreamSlots = 2 * CHANNELS;
  localparam int unsigned FlagLast = 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // job handoff; the front may withdraw an offer (a symbol write may overwrite the job), but
  // an offer that stays is the same job
  a_job_held :
  assert property (job_valid && !job_ready ##1 job_valid |-> $stable(job));
  a_job_known :
  assert property (!$isunknown({job_valid, job_ready, job_abort, job_copied}));

  // one job in copy
  logic in_copy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) in_copy_q <= 1'b0;
    else if (job_valid && job_ready) in_copy_q <= 1'b1;
    else if (job_copied || job_abort) in_copy_q <= 1'b0;
  end

  a_one_in_copy :
  assert property (job_ready |-> !in_copy_q);
  a_copy_matches :
  assert property (in_copy_q == copying);
  a_copied_in_copy :
  assert property (job_copied |-> in_copy_q && !job_abort);
  a_abort_in_copy :
  assert property (job_abort |-> in_copy_q);

  // engine starts
  a_vit_start_held :
  assert property (vit_start_valid && !vit_start_ready |=> vit_start_valid && $stable(
      vit_start_steps
  ) && $stable(
      vit_start_base
  ));
  a_ldpc_start_held :
  assert property (ldpc_start_valid && !ldpc_start_ready |=> ldpc_start_valid && $stable(
      ldpc_start_base
  ));
  a_gf_start_held :
  assert property (gf_start_valid && !gf_start_ready |=> gf_start_valid && $stable(
      gf_start_code
  ) && $stable(
      gf_start_base
  ));
  a_one_start :
  assert property ($onehot0({vit_start_valid, ldpc_start_valid, gf_start_valid}));
  a_vit_done_running :
  assert property (vit_done_valid |-> vit_running);
  a_ldpc_done_running :
  assert property (ldpc_done_valid |-> ldpc_running);
  a_gf_done_running :
  assert property (gf_done_valid |-> gf_running);

  // an engine runs from its start handshake to its done, one at a time
  logic vit_open_q;
  logic ldpc_open_q;
  logic gf_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vit_open_q  <= 1'b0;
      ldpc_open_q <= 1'b0;
      gf_open_q   <= 1'b0;
    end else begin
      if (vit_start_valid && vit_start_ready) vit_open_q <= 1'b1;
      else if (vit_done_valid) vit_open_q <= 1'b0;
      if (ldpc_start_valid && ldpc_start_ready) ldpc_open_q <= 1'b1;
      else if (ldpc_done_valid) ldpc_open_q <= 1'b0;
      if (gf_start_valid && gf_start_ready) gf_open_q <= 1'b1;
      else if (gf_done_valid) gf_open_q <= 1'b0;
    end
  end

  a_one_engine :
  assert property ($onehot0({vit_open_q, ldpc_open_q, gf_open_q}));
  a_start_engines_idle :
  assert property (vit_start_valid || ldpc_start_valid || gf_start_valid |->
                   !vit_open_q && !ldpc_open_q && !gf_open_q);
  a_gf_run_after_start :
  assert property ($rose(gf_running) |-> $past(gf_start_valid && gf_start_ready));
  a_gf_running_open :
  assert property (gf_running |-> gf_open_q);

  // buffer reads only while the engine runs
  a_vit_buf_read :
  assert property (vit_buf_rd_en |-> vit_running);
  a_ldpc_buf_read :
  assert property (ldpc_buf_rd_en |-> ldpc_running);
  a_gf_buf_read :
  assert property (gf_buf_rd_en |-> gf_running);

  // bit port addresses
  a_vit_bit_addr :
  assert property (vit_bit_valid |-> vit_running && vit_bit_addr < part_bits);
  a_ldpc_bit_addr :
  assert property (ldpc_bit_valid |-> ldpc_running && ldpc_bit_addr < part_bits);
  a_gf_bit_addr :
  assert property (gf_bit_valid |-> gf_running && gf_bit_addr < part_bits);

  // every GF(64) bit exactly once, all of them before the done
  logic [DEC_PART_BITS_MAX-1:0] gf_seen_q;
  logic [DEC_PART_BITS_MAX-1:0] gf_wanted;

  assign gf_wanted = (DEC_PART_BITS_MAX'(1) << part_bits) - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || gf_start_valid && gf_start_ready) gf_seen_q <= '0;
    else if (gf_bit_valid) gf_seen_q[gf_bit_addr] <= 1'b1;
  end

  a_gf_bit_once :
  assert property (gf_bit_valid |-> !gf_seen_q[gf_bit_addr]);
  a_gf_bit_before_done :
  assert property (gf_done_valid |-> !gf_bit_valid);
  a_gf_bits_complete :
  assert property (gf_done_valid |-> (gf_seen_q & gf_wanted) == gf_wanted);

  // record port
  // verilator lint_off UNUSEDSIGNAL
  // the fields that the checks read
  rec_header_t header;
  dec_rec_time_t time_fields;
  // verilator lint_on UNUSEDSIGNAL
  logic in_record_q;
  logic [3:0] beats_q;
  logic [3:0] length_q;

  assign header = record_data[63:0];
  assign time_fields = record_data[127:64];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record_q <= 1'b0;
      beats_q <= '0;
      length_q <= '0;
    end else if (record_valid && record_ready) begin
      in_record_q <= !record_last;
      beats_q <= record_last ? '0 : beats_q + 1'b1;
      if (!in_record_q) length_q <= header.length_beats;
    end
  end

  a_record_held :
  assert property (record_valid && !record_ready |=> record_valid && $stable(
      record_data
  ) && $stable(
      record_last
  ));
  a_record_ring :
  assert property (record_valid |-> record_ring == RING_DEC);
  a_record_header :
  assert property (record_valid && !in_record_q |-> header.rec_type == REC_DEC &&
                   header.length_beats >= 4'd2 && header.length_beats <= 4'(MAX_RECORD_BEATS));
  a_record_length :
  assert property (record_valid && in_record_q |-> record_last == (beats_q + 1'b1 == length_q));
  a_record_not_single :
  assert property (record_valid && !in_record_q |-> !record_last);

  // parts of a stream in order
  logic [StreamSlots-1:0] open_q;
  logic [StreamSlots-1:0][DEC_PART_W-1:0] part_q;
  logic [StreamSlots-1:0][DEC_FRAME_NUM_W-1:0] frame_q;
  logic [$clog2(StreamSlots)-1:0] slot;
  logic header_beat;

  assign slot = ($bits(slot))'({header.ch, header.flags[0]});
  assign header_beat = record_valid && record_ready && !in_record_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (header_beat) begin
      open_q[slot]  <= !header.flags[FlagLast];
      part_q[slot]  <= time_fields.part;
      frame_q[slot] <= time_fields.frame;
    end
  end

  a_part_order :
  assert property (header_beat |-> open_q[slot] ?
                   time_fields.part == part_q[slot] + 1'b1 && time_fields.frame == frame_q[slot] :
                   time_fields.part == '0);

endmodule
