module rb_acq
  import rb_pkg::*;
  import rb_acq_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
           rb_reg_if.unit          regs,
           rb_ring_rd_if.requester snap_rd,
           rb_ring_status_if.user  ring_status,
           rb_chip_if.lane         chip,
           rb_record_if.source     record,
    output logic                   snapshot_active,
    output logic                   irq_done
);

  typedef enum logic [2:0] {
    ACQ_IDLE     = 3'd0,
    ACQ_SNAPSHOT = 3'd1,
    ACQ_CODE     = 3'd2,
    ACQ_SEARCH   = 3'd3,
    ACQ_RECORD   = 3'd4
  } acq_state_t;

  typedef enum int unsigned {
    FLAG_DONE    = 0,
    FLAG_ABORTED = 1,
    FLAG_LOST    = 2
  } acq_flag_t;

  localparam int unsigned BeatIndexW = $clog2(ACQ_BEATS);
  localparam logic [BeatIndexW-1:0] LastBeat = BeatIndexW'(ACQ_BEATS - 1);

  acq_cfg_t cfg;
  acq_state_t state_q;
  logic start;
  logic start_reuse;
  logic abort_req;
  logic aborted_q;
  logic lost_q;
  logic snap_valid_q;
  logic search_started_q;
  logic [SEQ_W-1:0] count_q;
  logic [ACQ_CYCLES_W-1:0] cycles_q;
  logic [ACQ_CYCLES_W-1:0] last_cycles_q;
  logic [BeatIndexW-1:0] beat_q;
  logic stop;

  logic snap_start;
  logic snap_finished;
  logic snap_lost;
  logic [SCOUNT_W-1:0] first_sample;
  stream_t first_stream;
  logic snap_en;
  logic [SNAP_WORD_W-2:0] snap_addr;
  logic [RING_WORD_W-1:0] snap_data;

  logic code_start;
  logic code_running;
  logic code_finished;
  logic code_en;
  logic [$clog2(CODE_WORDS)-1:0] code_addr;
  logic [CHIP_BEAT-1:0] code_data;

  logic search_start;
  logic feed_running;
  logic acc_en;
  logic [FFT_LOG2-ACC_LANE_W-1:0] acc_addr;
  logic [ACC_LANES*$bits(cplx_t)-1:0] acc_data;
  logic frame_valid;
  frame_t frame;
  logic fft_advance;
  cplx_t fft_in_data;
  fft_tag_t fft_in_tag;
  // verilator lint_off UNUSEDSIGNAL
  // checker-only signals
  logic [FFT_LOG2-1:0] fft_in_pos;
  fft_tag_t fft_out_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic fft_out_valid;
  logic [FFT_LOG2-1:0] fft_out_pos;
  cplx_t fft_out_data;

  logic spectrum_busy;
  logic offer_valid;
  peak_t offer;
  peak_t [PEAKS-1:0] peaks;
  logic [POWER_SUM_W-1:0] power_sum;
  logic [CELL_COUNT_W-1:0] cell_count;

  // registers
  rb_acq_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs          (regs),
      .stream_running(ring_status.running),
      .busy          (state_q != ACQ_IDLE),
      .snapshot_phase(state_q == ACQ_SNAPSHOT),
      .search_phase  (state_q == ACQ_CODE || state_q == ACQ_SEARCH),
      .snap_valid    (snap_valid_q),
      .count         (count_q),
      .last_cycles   (last_cycles_q),
      .cfg           (cfg),
      .start         (start),
      .start_reuse   (start_reuse),
      .abort_req     (abort_req)
  );

  // an abort stays in force until the record, so a phase that starts after it still stops
  assign stop = abort_req || aborted_q;

  // search phases
  assign snap_start = state_q == ACQ_IDLE && start && !start_reuse;
  assign code_start = (state_q == ACQ_IDLE && start && start_reuse) ||
      (state_q == ACQ_SNAPSHOT && snap_finished && !snap_lost && !aborted_q && !abort_req);
  assign search_start = state_q == ACQ_CODE && code_finished;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ACQ_IDLE;
      aborted_q <= 1'b0;
      lost_q <= 1'b0;
      snap_valid_q <= 1'b0;
      search_started_q <= 1'b0;
      count_q <= '0;
      cycles_q <= '0;
      last_cycles_q <= '0;
      beat_q <= '0;
    end else begin
      if (state_q != ACQ_IDLE && state_q != ACQ_RECORD && cycles_q != '1) begin
        cycles_q <= cycles_q + 1'b1;
      end
      if (abort_req && state_q != ACQ_RECORD) aborted_q <= 1'b1;
      unique case (state_q)
        ACQ_IDLE: begin
          if (start) begin
            state_q <= start_reuse ? ACQ_CODE : ACQ_SNAPSHOT;
            aborted_q <= 1'b0;
            lost_q <= 1'b0;
            cycles_q <= ACQ_CYCLES_W'(1);
            if (!start_reuse) snap_valid_q <= 1'b0;
          end
        end
        ACQ_SNAPSHOT: begin
          if (snap_finished) begin
            if (snap_lost) begin
              lost_q  <= 1'b1;
              state_q <= ACQ_RECORD;
            end else if (aborted_q || abort_req) begin
              state_q <= ACQ_RECORD;
            end else begin
              snap_valid_q <= 1'b1;
              state_q <= ACQ_CODE;
            end
          end
        end
        ACQ_CODE: begin
          if (code_finished) begin
            state_q <= ACQ_SEARCH;
            search_started_q <= 1'b0;
          end else if (aborted_q && !code_running) begin
            state_q <= ACQ_RECORD;
          end
        end
        ACQ_SEARCH: begin
          search_started_q <= 1'b1;
          if (search_started_q && !feed_running && !spectrum_busy) state_q <= ACQ_RECORD;
        end
        default: begin
          if (record.ready) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == LastBeat) begin
              state_q <= ACQ_IDLE;
              count_q <= count_q + 1'b1;
              last_cycles_q <= cycles_q;
            end
          end
        end
      endcase
    end
  end

  rb_acq_snap u_snap (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .start       (snap_start),
      .abort_req   (stop),
      .ring        (snap_rd),
      .status      (ring_status),
      .finished    (snap_finished),
      .lost        (snap_lost),
      .active      (snapshot_active),
      .first_sample(first_sample),
      .first_stream(first_stream),
      .search_en   (snap_en),
      .search_addr (snap_addr),
      .search_data (snap_data)
  );

  rb_acq_code u_code (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .start      (code_start),
      .abort_req  (stop),
      .chip       (chip),
      .running    (code_running),
      .finished   (code_finished),
      .search_en  (code_en),
      .search_addr(code_addr),
      .search_data(code_data)
  );

  rb_acq_feed u_feed (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .start      (search_start),
      .abort_req  (stop),
      .running    (feed_running),
      .snap_en    (snap_en),
      .snap_addr  (snap_addr),
      .snap_data  (snap_data),
      .code_en    (code_en),
      .code_addr  (code_addr),
      .code_data  (code_data),
      .acc_en     (acc_en),
      .acc_addr   (acc_addr),
      .acc_data   (acc_data),
      .frame_valid(frame_valid),
      .frame      (frame),
      .fft_advance(fft_advance),
      .fft_data   (fft_in_data),
      .fft_tag    (fft_in_tag)
  );

  rb_acq_fft u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (fft_advance),
      .in_data  (fft_in_data),
      .in_tag   (fft_in_tag),
      .in_pos   (fft_in_pos),
      .out_valid(fft_out_valid),
      .out_pos  (fft_out_pos),
      .out_data (fft_out_data),
      .out_tag  (fft_out_tag)
  );

  rb_acq_spectrum u_spectrum (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .clear      (search_start),
      .frame_valid(frame_valid),
      .frame      (frame),
      .fft_valid  (fft_out_valid),
      .fft_pos    (fft_out_pos),
      .fft_data   (fft_out_data),
      .acc_en     (acc_en),
      .acc_addr   (acc_addr),
      .acc_data   (acc_data),
      .busy       (spectrum_busy),
      .offer_valid(offer_valid),
      .offer      (offer),
      .power_sum  (power_sum),
      .cell_count (cell_count)
  );

  rb_acq_peaks u_peaks (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (search_start),
      .offer_valid(offer_valid),
      .offer      (offer),
      .peaks      (peaks)
  );

  // record
  rec_header_t header;
  logic [REC_FLAGS_W-1:0] flags;

  always_comb begin
    flags = '0;
    flags[FLAG_DONE] = !aborted_q && !lost_q;
    flags[FLAG_ABORTED] = aborted_q && !lost_q;
    flags[FLAG_LOST] = lost_q;
    header = '0;
    header.rec_type = REC_ACQ;
    header.ch = cfg.ch;
    header.length_beats = REC_LENGTH_W'(ACQ_BEATS);
    header.seq = count_q;
    header.flags = flags;
  end

  always_comb begin
    record.data = '0;
    unique case (beat_q)
      BeatIndexW'(0): record.data = BEAT_W'({first_stream, first_sample, header});
      BeatIndexW'(1): record.data = {cycles_q, cell_count, power_sum};
      BeatIndexW'(2): record.data = {peaks[1], peaks[0]};
      default: record.data = {peaks[3], peaks[2]};
    endcase
  end

  assign record.valid = state_q == ACQ_RECORD;
  assign record.last = beat_q == LastBeat;
  assign record.ring = RING_ACQ;
  assign irq_done = state_q == ACQ_RECORD && record.ready && beat_q == LastBeat;

endmodule
