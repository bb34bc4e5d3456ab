module rb_dec_chk
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32,
    parameter int unsigned JOBS = 128,
    parameter int unsigned FLUSH_PORTS = 3
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         req_valid,
    input logic                                         req_ready,
    input logic                                         resp_valid,
    input logic     [FLUSH_PORTS-1:0]                   flush_valid,
    input logic     [FLUSH_PORTS-1:0][DEC_STREAM_W-1:0] flush_stream,
    input logic                                         job_made,
    input logic                                         queue_empty,
    input logic                                         job_valid,
    input logic                                         job_ready,
    input dec_job_t                                     job,
    input logic                                         job_abort,
    input logic                                         job_copied,
    input logic                                         vit_start_valid,
    input logic                                         vit_start_ready,
    input logic                                         vit_done_valid,
    input logic                                         ldpc_start_valid,
    input logic                                         ldpc_start_ready,
    input logic                                         ldpc_done_valid,
    input logic                                         gf_start_valid,
    input logic                                         gf_start_ready,
    input logic                                         gf_done_valid,
    input logic                                         record_valid,
    input logic                                         record_ready,
    input logic                                         record_last,
    input ring_id_t                                     record_ring,
    input logic     [     BEAT_W-1:0]                   record_data,
    input logic                                         ev_drop,
    input logic                                         ev_flushed,
    input logic                                         ev_frame,
    input logic                                         irq_drop
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int unsigned Slots = 1 << (CH_W + 1);
  localparam int unsigned CountW = 32;
  localparam int unsigned AbortCycles = 4;
  localparam int unsigned QuietCycles = 16;
  localparam int unsigned FlagLast = 1;
  localparam int unsigned HalfFrames = 1 << (DEC_FRAME_NUM_W - 1);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // register bus
  logic reg_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) reg_busy_q <= 1'b0;
    else if (req_valid && req_ready) reg_busy_q <= 1'b1;
    else if (resp_valid) reg_busy_q <= 1'b0;
  end

  a_reg_answer_requested :
  assert property (resp_valid |-> reg_busy_q);
  a_reg_one_access :
  assert property (reg_busy_q && !resp_valid |-> !req_ready);

  // job handoff
  logic in_copy_q;
  logic [CountW-1:0] decoding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_copy_q  <= 1'b0;
      decoding_q <= '0;
    end else begin
      if (job_valid && job_ready) in_copy_q <= 1'b1;
      else if (job_abort || job_copied) in_copy_q <= 1'b0;
      decoding_q <= decoding_q + CountW'(job_copied) - CountW'(ev_frame);
    end
  end

  // an offer may be withdrawn for a symbol write, but one that stays is the same job
  a_job_held :
  assert property (job_valid && !job_ready ##1 job_valid |-> $stable(job));
  a_job_one_in_copy :
  assert property (job_valid && job_ready |-> !in_copy_q);
  a_job_end_once :
  assert property (!(job_abort && job_copied));
  a_job_abort_in_copy :
  assert property (job_abort |-> in_copy_q);
  a_job_copied_in_copy :
  assert property (job_copied |-> in_copy_q);
  a_job_abort_counted :
  assert property (job_abort |-> ##[0:AbortCycles] (ev_drop || ev_flushed));
  a_frame_after_copy :
  assert property (ev_frame |-> decoding_q != '0);

  // engines
  logic vit_running_q;
  logic ldpc_running_q;
  logic gf_running_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vit_running_q  <= 1'b0;
      ldpc_running_q <= 1'b0;
      gf_running_q   <= 1'b0;
    end else begin
      if (vit_start_valid && vit_start_ready) vit_running_q <= 1'b1;
      else if (vit_done_valid) vit_running_q <= 1'b0;
      if (ldpc_start_valid && ldpc_start_ready) ldpc_running_q <= 1'b1;
      else if (ldpc_done_valid) ldpc_running_q <= 1'b0;
      if (gf_start_valid && gf_start_ready) gf_running_q <= 1'b1;
      else if (gf_done_valid) gf_running_q <= 1'b0;
    end
  end

  a_vit_done_started :
  assert property (vit_done_valid |-> vit_running_q);
  a_ldpc_done_started :
  assert property (ldpc_done_valid |-> ldpc_running_q);
  a_gf_done_started :
  assert property (gf_done_valid |-> gf_running_q);
  a_one_engine :
  assert property ($onehot0({vit_running_q, ldpc_running_q, gf_running_q}));
  a_engine_start_idle :
  assert property (vit_start_valid || ldpc_start_valid || gf_start_valid |->
                   !vit_running_q && !ldpc_running_q && !gf_running_q);
  a_engines_while_decoding :
  assert property (vit_running_q || ldpc_running_q || gf_running_q |-> decoding_q != '0);

  // every job made ends in exactly one of its records, a drop or a flush count; a frame
  // that meets a full queue counts as made and ends in its drop
  logic [CountW-1:0] made_q;
  logic [CountW-1:0] ends_q;
  logic [$clog2(QuietCycles+1)-1:0] quiet_q;
  logic quiet;

  assign quiet = queue_empty && !in_copy_q && decoding_q == '0 && !job_made && !ev_drop
      && !ev_flushed && !ev_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      made_q  <= '0;
      ends_q  <= '0;
      quiet_q <= '0;
    end else begin
      made_q <= made_q + CountW'(job_made);
      ends_q <= ends_q + CountW'(ev_frame) + CountW'(ev_drop) + CountW'(ev_flushed);
      if (!quiet) quiet_q <= '0;
      else if (quiet_q != ($bits(quiet_q))'(QuietCycles)) quiet_q <= quiet_q + 1'b1;
    end
  end

  a_no_end_without_job :
  assert property (made_q - ends_q <= CountW'(JOBS + 2));
  a_every_job_ends :
  assert property (quiet_q == ($bits(quiet_q))'(QuietCycles) |-> made_q == ends_q);

  // flushes of each stream as the front applies them, because a copy is ordered against a
  // flush only there
  function automatic logic [CH_W:0] slot_of(input logic [DEC_STREAM_W-1:0] stream);
    if (stream < DEC_STREAM_W'(Channels)) return {CH_W'(stream), 1'b0};
    return {CH_W'(stream - DEC_STREAM_W'(Channels) + DEC_STREAM_W'(L1_CHANNELS)), 1'b1};
  endfunction

  logic [Slots-1:0] flush;

  always_comb begin
    flush = '0;
    for (int port = 0; port < FLUSH_PORTS; port++) begin
      if (flush_valid[port]) flush[slot_of(flush_stream[port])] = 1'b1;
    end
  end

  // the first job copied after a flush of its stream may restart the frame numbers, and the
  // mark stays with that job until its records have left
  logic [CH_W:0] job_slot_q;
  logic [Slots-1:0] copied;
  logic [Slots-1:0] flushed_q;
  logic job_restart_q;

  always_comb begin
    copied = '0;
    if (job_copied) copied[job_slot_q] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed_q <= '0;
      job_restart_q <= 1'b0;
    end else begin
      flushed_q <= flushed_q & ~copied | flush;
      if (job_copied) job_restart_q <= flushed_q[job_slot_q];
    end
    if (job_valid && job_ready) job_slot_q <= {job.ch, job.lobe};
  end

  // records of a stream in frame and part order
  // verilator lint_off UNUSEDSIGNAL
  // the fields that the checks read
  rec_header_t header;
  dec_rec_time_t time_fields;
  // verilator lint_on UNUSEDSIGNAL
  logic in_record_q;
  logic header_beat;
  logic [CH_W:0] slot;
  logic [Slots-1:0] seen_q;
  logic [Slots-1:0] open_q;
  logic [DEC_FRAME_NUM_W-1:0] frame_q[Slots];
  logic [DEC_PART_W-1:0] part_q[Slots];
  logic [DEC_FRAME_NUM_W-1:0] frame_step;
  logic in_order;

  assign header = record_data[63:0];
  assign time_fields = record_data[127:64];
  assign header_beat = record_valid && record_ready && !in_record_q;
  assign slot = {header.ch, header.flags[0]};
  assign frame_step = time_fields.frame - frame_q[slot];

  always_comb begin
    if (!seen_q[slot]) in_order = time_fields.part == '0;
    else if (open_q[slot])
      in_order = time_fields.frame == frame_q[slot] && time_fields.part == part_q[slot] + 1'b1;
    else
      in_order = time_fields.part == '0 && (frame_step != '0
        && frame_step < DEC_FRAME_NUM_W'(HalfFrames) || job_restart_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record_q <= 1'b0;
      seen_q <= '0;
      open_q <= '0;
    end else begin
      if (record_valid && record_ready) in_record_q <= !record_last;
      if (header_beat) begin
        seen_q[slot] <= 1'b1;
        open_q[slot] <= !header.flags[FlagLast];
      end
    end
    if (header_beat) begin
      frame_q[slot] <= time_fields.frame;
      part_q[slot]  <= time_fields.part;
    end
  end

  // the job path decodes one job at a time, so a record belongs to the job copied last
  a_record_of_job :
  assert property (header_beat |-> decoding_q == CountW'(1) && slot == job_slot_q);
  a_record_order :
  assert property (header_beat |-> in_order);

  // record framing: whole records of the header's length, held while not taken
  logic [3:0] beats_q;
  logic [3:0] length_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q  <= '0;
      length_q <= '0;
    end else if (record_valid && record_ready) begin
      beats_q <= record_last ? '0 : beats_q + 1'b1;
      if (!in_record_q) length_q <= header.length_beats;
    end
  end

  a_record_ring :
  assert property (record_valid |-> record_ring == RING_DEC);
  a_record_header :
  assert property (record_valid && !in_record_q |-> header.rec_type == REC_DEC
                   && header.length_beats >= 4'd2 && header.length_beats <= 4'(MAX_RECORD_BEATS));
  a_record_length :
  assert property (record_valid && in_record_q |-> record_last == (beats_q + 1'b1 == length_q));
  a_record_first_not_last :
  assert property (record_valid && !in_record_q |-> !record_last);
  a_record_held :
  assert property (record_valid && !record_ready |=> record_valid && $stable(
      record_data
  ) && $stable(
      record_last
  ));
  a_record_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !record_valid);

  // drop interrupt
  a_irq_drop :
  assert property ($past(rst_n) |-> irq_drop == $past(ev_drop));

endmodule
