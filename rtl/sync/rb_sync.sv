module rb_sync
  import rb_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned CHANNELS = 80
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,
    rb_disc_if.monitor disc,
    rb_nco_update_if.sched loop_update,
    rb_nco_update_if.loop update,
    rb_record_if.source record,
    rb_sec_rd_if.sync sec_rd,
    rb_sym_if.source symbols,
    // verilator lint_off UNUSEDSIGNAL
    input logic [SYNC_TOL_W-1:0] tol_signed,
    input logic [SYNC_TOL_W-1:0] tol_magnitude
    // verilator lint_on UNUSEDSIGNAL
);

  // settings of the former global register at their reset values
  localparam logic [SYNC_EPOCHS_W-1:0] bit_epochs = '0;
  localparam logic [SYNC_WIN_W-1:0] bit_win = SYNC_WIN_W'(8);
  localparam logic symbols_on = 1'b0;
  localparam logic sec_on = 1'b0;

  assign symbols.valid = 1'b0;
  assign symbols.item  = '0;

  localparam int Bins = SYNC_MAX_EPOCHS;
  localparam int PosW = $clog2(SYNC_MAX_EPOCHS);
  localparam int BinW = SYNC_WIN_W;
  localparam int TotalW = 8;
  localparam int SumW = 24;
  localparam int AdvanceW = EPOCH_W + 1;
  localparam int IndexW = CHUNK_W + CHUNK_LOG2;
  localparam int SecBitW = SEC_IDX_W - SEC_WORD_W;
  localparam int StateWidth = 320;
  localparam int BinLsb = 24;
  localparam int TotalLsb = 48;
  localparam int ScoreLsb = 16;
  localparam int LenLsb = 32;
  localparam int FlagsW = 8;
  localparam int LengthW = 4;
  localparam int StateDepth = MAX_CHANNELS;
  localparam int SignedShift = 3;
  localparam int MagnitudeShift = 4;

  typedef logic [SEC_LEN_W-1:0] sec_count_t;

  typedef struct packed {
    logic                      sec_locked;
    logic [SEC_IDX_W-1:0]      sec_hyp;
    sec_count_t                sec_score;
    sec_count_t                sec_count;
    sec_count_t                seg_agree;
    sec_count_t                seg_count;
    logic [SEQ_W-1:0]          seq;
    logic                      moving;
    logic [PosW-1:0]           delta;
    logic signed [SumW-1:0]    sum_data;
    logic signed [SumW-1:0]    sum_pilot;
    logic                      locked;
    logic                      prev_valid;
    logic                      prev_sign;
    logic [PosW-1:0]           pos;
    logic [TotalW-1:0]         total;
    logic [Bins-1:0][BinW-1:0] histogram;
    logic [GEN_W-1:0]          gen;
  } sync_state_t;

  typedef struct packed {
    logic [CH_W-1:0]          ch;
    logic [GEN_W-1:0]         gen;
    logic [IndexW-1:0]        index;
    logic signed [DISC_W-1:0] sym_p;
    logic signed [DISC_W-1:0] sym_dp;
    logic signed [DISC_W-1:0] sym_p0;
    logic                     sync_applied;
    logic                     magnitude;
    logic [EPOCH_W-1:0]       int_len;
    logic [SEC_IDX_W-1:0]     sec_base;
    logic [SEC_LEN_W-1:0]     sec_len;
    logic [SEC_IDX_W-1:0]     sec_idx;
  } set_t;

  // symbol record layout
  typedef struct packed {
    logic [FlagsW-4:0] reserved;
    logic              sec_event;
    logic              bit_locked;
    logic              event_record;
  } sym_flags_t;

  typedef struct packed {
    logic [BEAT_W-IndexW-$bits(rec_header_t)-1:0] reserved;
    logic [IndexW-1:0]                            index;
    rec_header_t                                  header;
  } sym_head_beat_t;

  typedef struct packed {
    logic [BEAT_W-TotalW-2*SumW-1:0] reserved;
    logic [TotalW-1:0]               epochs;
    logic [SumW-1:0]                 sum_data;
    logic [SumW-1:0]                 sum_pilot;
  } sym_detail_t;

  typedef struct packed {
    logic [BEAT_W-TotalLsb-TotalW-1:0] reserved_c;
    logic [TotalW-1:0]                 total;
    logic [TotalLsb-BinLsb-BinW-1:0]   reserved_b;
    logic [BinW-1:0]                   bin;
    logic [BinLsb-PosW-1:0]            reserved_a;
    logic [PosW-1:0]                   pos;
  } bit_event_t;

  typedef struct packed {
    logic [BEAT_W-LenLsb-SEC_LEN_W-1:0]   reserved_c;
    sec_count_t                           len;
    logic [LenLsb-ScoreLsb-SEC_LEN_W-1:0] reserved_b;
    sec_count_t                           score;
    logic [ScoreLsb-SEC_IDX_W-1:0]        reserved_a;
    logic [SEC_IDX_W-1:0]                 hyp;
  } sec_event_t;

  // sets taken by the loop
  logic pending_q;
  set_t pending_set_q;
  logic set_taken;
  logic update_taken;

  assign set_taken = disc.valid && disc.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (set_taken) begin
      pending_q <= 1'b1;
    end else if (update_taken) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (set_taken) begin
      pending_set_q <= '{
          ch: disc.disc.ch,
          gen: disc.disc.gen,
          index: {disc.disc.chunk, disc.disc.offset},
          sym_p: disc.disc.sym_p,
          sym_dp: disc.disc.sym_dp,
          sym_p0: disc.disc.sym_p0,
          sync_applied: disc.disc.sync_applied,
          magnitude: disc.disc.cfg.pll_type == PLL_COSTAS,
          int_len: disc.disc.int_len,
          sec_base: disc.disc.sec_base,
          sec_len: disc.disc.sec_len,
          sec_idx: disc.disc.sec_idx
      };
    end
  end

  // one update at a time
  typedef enum logic [2:0] {
    SYNC_IDLE     = 3'd0,
    SYNC_READ     = 3'd1,
    SYNC_POS      = 3'd2,
    SYNC_ASK_LANE = 3'd3,
    SYNC_ASK_HYP  = 3'd4,
    SYNC_WAIT     = 3'd5,
    SYNC_STEP     = 3'd6,
    SYNC_OFFER    = 3'd7
  } sync_phase_t;

  sync_phase_t phase_q;
  logic search;
  nco_update_t held_update_q;
  logic from_set_q;
  // verilator lint_off UNUSEDSIGNAL
  // the set's channel is kept for the pairing check
  set_t set_q;
  // verilator lint_on UNUSEDSIGNAL
  logic second_answer;
  logic release_update;

  assign loop_update.ready = rst_n && phase_q == SYNC_IDLE;
  assign update_taken = loop_update.valid && loop_update.ready;

  logic [SYNC_EPOCHS_W-1:0] bit_epochs_q;
  logic [SYNC_WIN_W-1:0] bit_win_q;
  logic symbols_on_q;
  logic sec_on_q;

  always_ff @(posedge clk) begin
    if (update_taken) begin
      held_update_q <= loop_update.update;
      from_set_q <= pending_q;
      set_q <= pending_set_q;
      bit_epochs_q <= bit_epochs;
      bit_win_q <= bit_win;
      symbols_on_q <= symbols_on;
      sec_on_q <= sec_on;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= SYNC_IDLE;
    end else begin
      unique case (phase_q)
        SYNC_IDLE:     if (update_taken) phase_q <= SYNC_READ;
        SYNC_READ:     phase_q <= SYNC_POS;
        SYNC_POS:      phase_q <= search ? SYNC_ASK_LANE : SYNC_STEP;
        SYNC_ASK_LANE: if (sec_rd.ready) phase_q <= SYNC_ASK_HYP;
        SYNC_ASK_HYP:  if (sec_rd.ready) phase_q <= SYNC_WAIT;
        SYNC_WAIT:     if (second_answer) phase_q <= SYNC_STEP;
        SYNC_STEP:     phase_q <= SYNC_OFFER;
        default:       if (release_update) phase_q <= SYNC_IDLE;
      endcase
    end
  end

  // per-channel state
  logic [MAX_CHANNELS-1:0] seen_q;
  logic ram_en;
  logic ram_we;
  // verilator lint_off UNUSEDSIGNAL
  // spare bits of the state word
  logic [StateWidth-1:0] ram_rdata;
  // verilator lint_on UNUSEDSIGNAL
  sync_state_t state_next_q;

  rb_ram_sp #(
      .DEPTH(StateDepth),
      .WIDTH(StateWidth)
  ) u_state (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_we ? held_update_q.ch : loop_update.update.ch),
      .wdata(StateWidth'(state_next_q)),
      .rdata(ram_rdata)
  );

  assign ram_en = update_taken || ram_we;
  assign ram_we = phase_q == SYNC_OFFER && release_update;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (phase_q == SYNC_STEP && !from_set_q) begin
      seen_q[held_update_q.ch] <= 1'b1;
    end
  end

  // read stage
  sync_state_t state_q;
  sync_state_t state_read;
  logic current_q;

  assign state_read = sync_state_t'(ram_rdata[$bits(sync_state_t)-1:0]);

  always_ff @(posedge clk) begin
    if (phase_q == SYNC_READ) begin
      state_q   <= state_read;
      current_q <= seen_q[held_update_q.ch] && state_read.gen == set_q.gen;
    end
  end

  // restoring remainder, modulus 1 to SYNC_MAX_EPOCHS
  function automatic logic [PosW-1:0] remainder(input logic [AdvanceW-1:0] value,
                                                input logic [SYNC_EPOCHS_W-1:0] modulus);
    logic [AdvanceW:0] rest;
    rest = '0;
    for (int index = AdvanceW - 1; index >= 0; index--) begin
      rest = {rest[AdvanceW-1:0], value[index]};
      if (rest >= (AdvanceW + 1)'(modulus)) rest = rest - (AdvanceW + 1)'(modulus);
    end
    return rest[PosW-1:0];
  endfunction

  // position stage
  logic [SYNC_EPOCHS_W-1:0] epochs;
  logic [EPOCH_W-1:0] length;
  logic moving_after;
  logic [AdvanceW-1:0] advance;
  logic [PosW-1:0] boundary_q;

  // a set with sync_applied ends the pending move before anything else is decided
  always_comb begin
    epochs = bit_epochs_q > SYNC_EPOCHS_W'(Bins) ? SYNC_EPOCHS_W'(Bins) : bit_epochs_q;
    length = set_q.int_len == '0 ? EPOCH_W'(1) : set_q.int_len;
    moving_after = state_q.moving && !set_q.sync_applied;
    advance = AdvanceW'(state_q.pos) + AdvanceW'(length);
    if (state_q.moving && set_q.sync_applied) advance = advance - AdvanceW'(state_q.delta);
  end

  always_ff @(posedge clk) begin
    if (phase_q == SYNC_POS) begin
      boundary_q <= remainder(advance, epochs < SYNC_EPOCHS_W'(2) ? SYNC_EPOCHS_W'(1) : epochs);
    end
  end

  // hypothesis index and closed score
  logic [SEC_LEN_W:0] hyp_index;
  logic segment_close;
  sec_count_t closed_score;
  logic search_q;
  sec_count_t closed_score_q;
  sec_count_t seg_agree_q;
  sec_count_t seg_count_q;
  sec_count_t threshold_q;
  // base plus index stays below the 2,048 bits of a channel, which the commit check ensures
  logic [SEC_IDX_W-1:0] lane_bit_q;
  logic [SEC_IDX_W-1:0] hyp_bit_q;
  logic lane_chip_q;
  logic hyp_chip_q;
  logic first_answer_q;

  function automatic sec_count_t fold(input sec_count_t agree, input sec_count_t count,
                                      input logic magnitude);
    sec_count_t disagree;
    disagree = count - agree;
    return magnitude && disagree > agree ? disagree : agree;
  endfunction

  always_comb begin
    search = from_set_q && current_q && sec_on_q && !state_q.sec_locked && !moving_after &&
        set_q.int_len == EPOCH_W'(1) && set_q.sec_len >= SEC_LEN_W'(2) &&
        SEC_LEN_W'(set_q.sec_idx) < set_q.sec_len;
    hyp_index = (SEC_LEN_W + 1)'(set_q.sec_idx) + (SEC_LEN_W + 1)'(state_q.sec_hyp);
    if (hyp_index >= (SEC_LEN_W + 1)'(set_q.sec_len)) begin
      hyp_index = hyp_index - (SEC_LEN_W + 1)'(set_q.sec_len);
    end
    segment_close = hyp_index == '0 && state_q.seg_count != '0;
    closed_score  = state_q.sec_score;
    if (segment_close) begin
      closed_score = state_q.sec_score +
          fold(state_q.seg_agree, state_q.seg_count, set_q.magnitude);
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == SYNC_POS) begin
      search_q <= search;
      closed_score_q <= closed_score;
      seg_agree_q <= segment_close ? '0 : state_q.seg_agree;
      seg_count_q <= segment_close ? '0 : state_q.seg_count;
      threshold_q <= set_q.sec_len - (set_q.magnitude ? set_q.sec_len >> MagnitudeShift :
          set_q.sec_len >> SignedShift);
      lane_bit_q <= set_q.sec_base + set_q.sec_idx;
      hyp_bit_q <= set_q.sec_base + SEC_IDX_W'(hyp_index);
    end
  end

  // secondary word reads
  always_ff @(posedge clk) begin
    if (!rst_n || phase_q == SYNC_POS) begin
      first_answer_q <= 1'b0;
    end else if (sec_rd.resp_valid) begin
      first_answer_q <= 1'b1;
    end
  end

  assign second_answer = sec_rd.resp_valid && first_answer_q;

  always_ff @(posedge clk) begin
    if (sec_rd.resp_valid && !first_answer_q)
      lane_chip_q <= sec_rd.resp_data[lane_bit_q[SecBitW-1:0]];
    if (second_answer) hyp_chip_q <= sec_rd.resp_data[hyp_bit_q[SecBitW-1:0]];
  end

  assign sec_rd.valid = rst_n && (phase_q == SYNC_ASK_LANE || phase_q == SYNC_ASK_HYP);
  assign sec_rd.ch = held_update_q.ch;
  assign sec_rd.word = phase_q == SYNC_ASK_HYP ? hyp_bit_q[SEC_IDX_W-1:SecBitW] :
      lane_bit_q[SEC_IDX_W-1:SecBitW];

  // synchronization step
  logic [BinW-1:0] win_count;
  logic enabled;
  logic [PosW-1:0] position;
  logic sign;
  logic lobe0_sign;
  logic change;
  logic [BinW-1:0] bin_next;
  logic [TotalW-1:0] total_next;
  logic win;
  logic [SYNC_EPOCHS_W-1:0] grid;
  logic [PosW-1:0] misalign;
  sync_state_t state_step;
  logic event_step;
  logic symbol_step;
  logic move_step;
  logic sec_event;
  logic agree;
  sec_count_t seg_agree_next;
  sec_count_t seg_count_next;
  sec_count_t sec_count_next;
  sec_count_t window_score;

  always_comb begin
    win_count = bit_win_q == '0 ? BinW'(1) : bit_win_q;
    enabled = epochs >= SYNC_EPOCHS_W'(2);
    position = SYNC_EPOCHS_W'(state_q.pos) >= epochs ? '0 : state_q.pos;
    sign = set_q.sym_p < 0;
    lobe0_sign = set_q.sym_p0 < 0;
    change = state_q.prev_valid && sign != state_q.prev_sign;
    bin_next = change && state_q.histogram[position] != '1 ? state_q.histogram[position] + 1'b1 :
        state_q.histogram[position];
    total_next = change && state_q.total != '1 ? state_q.total + 1'b1 : state_q.total;
    win = TotalW'(bin_next) >= TotalW'(win_count) &&
        (TotalW + 1)'({bin_next, 1'b0}) > (TotalW + 1)'(total_next);
    grid = AdvanceW'(length) < AdvanceW'(epochs) ? SYNC_EPOCHS_W'(length) : epochs;
    misalign = remainder(AdvanceW'(boundary_q), grid == '0 ? SYNC_EPOCHS_W'(1) : grid);

    agree = (lobe0_sign ^ lane_chip_q) == hyp_chip_q;
    seg_agree_next = seg_agree_q + sec_count_t'(agree);
    seg_count_next = seg_count_q + 1'b1;
    sec_count_next = state_q.sec_count + 1'b1;
    window_score = closed_score_q + fold(seg_agree_next, seg_count_next, set_q.magnitude);

    state_step = state_q;
    event_step = 1'b0;
    symbol_step = 1'b0;
    move_step = 1'b0;
    sec_event = 1'b0;
    if (!from_set_q) begin
      state_step = '0;
      state_step.gen = held_update_q.gen;
    end else if (current_q) begin
      state_step.moving = moving_after;
      if (search_q) begin
        state_step.sec_count = sec_count_next;
        state_step.sec_score = closed_score_q;
        state_step.seg_agree = seg_agree_next;
        state_step.seg_count = seg_count_next;
        if (sec_count_next >= set_q.sec_len) begin
          state_step.sec_score = '0;
          state_step.sec_count = '0;
          state_step.seg_agree = '0;
          state_step.seg_count = '0;
          if (window_score >= threshold_q) begin
            sec_event = 1'b1;
            state_step.sec_locked = 1'b1;
            state_step.moving = 1'b1;
            state_step.delta = '0;
            state_step.seq = state_q.seq + 1'b1;
          end else begin
            state_step.sec_hyp = SEC_LEN_W'(state_q.sec_hyp) + 1'b1 >= set_q.sec_len ? '0 :
                state_q.sec_hyp + 1'b1;
          end
        end
      end else if (enabled && !state_q.locked && length != EPOCH_W'(1)) begin
        state_step.prev_valid = 1'b0;
      end else if (enabled && !state_q.locked) begin
        state_step.histogram[position] = bin_next;
        state_step.total = total_next;
        if (win) begin
          event_step = 1'b1;
          state_step.locked = 1'b1;
          state_step.sum_pilot = SumW'(set_q.sym_p);
          state_step.sum_data = SumW'(set_q.sym_dp);
          state_step.pos = PosW'(1);
          state_step.seq = state_q.seq + 1'b1;
        end else begin
          state_step.pos = position == PosW'(epochs - SYNC_EPOCHS_W'(1)) ? '0 : position + 1'b1;
          state_step.prev_sign = sign;
          state_step.prev_valid = 1'b1;
        end
      end else if (enabled) begin
        state_step.pos = boundary_q;
        state_step.sum_pilot = state_q.sum_pilot + SumW'(set_q.sym_p);
        state_step.sum_data = state_q.sum_data + SumW'(set_q.sym_dp);
        if (boundary_q == '0) begin
          symbol_step = symbols_on_q;
          state_step.sum_pilot = '0;
          state_step.sum_data = '0;
          if (symbols_on_q) state_step.seq = state_q.seq + 1'b1;
        end else if (length != EPOCH_W'(1) && !moving_after && misalign != '0) begin
          move_step = 1'b1;
          state_step.moving = 1'b1;
          state_step.delta = misalign;
          state_step.sum_pilot = '0;
          state_step.sum_data = '0;
        end
      end
    end
  end

  // record of the step
  logic record_pending_q;
  logic [SYM_BEATS-1:0][BEAT_W-1:0] record_beats_q;
  nco_update_t out_update_q;
  sym_head_beat_t head_beat;
  sym_flags_t flags;
  sym_detail_t symbol_detail;
  bit_event_t bit_detail;
  sec_event_t sec_detail;

  always_comb begin
    flags = '0;
    flags.sec_event = sec_event;
    flags.bit_locked = state_step.locked;
    flags.event_record = event_step || sec_event;

    head_beat = '0;
    head_beat.index = set_q.index;
    head_beat.header.rec_type = REC_SYM;
    head_beat.header.ch = held_update_q.ch;
    head_beat.header.gen = held_update_q.gen;
    head_beat.header.length_beats = LengthW'(SYM_BEATS);
    head_beat.header.seq = state_q.seq;
    head_beat.header.flags = flags;

    symbol_detail = '0;
    symbol_detail.sum_pilot = state_q.sum_pilot + SumW'(set_q.sym_p);
    symbol_detail.sum_data = state_q.sum_data + SumW'(set_q.sym_dp);
    symbol_detail.epochs = TotalW'(epochs);

    bit_detail = '0;
    bit_detail.pos = position;
    bit_detail.bin = bin_next;
    bit_detail.total = total_next;

    sec_detail = '0;
    sec_detail.hyp = state_q.sec_hyp;
    sec_detail.score = window_score;
    sec_detail.len = set_q.sec_len;
  end

  always_ff @(posedge clk) begin
    if (phase_q == SYNC_STEP) begin
      record_beats_q[0] <= head_beat;
      if (sec_event) record_beats_q[1] <= sec_detail;
      else if (event_step) record_beats_q[1] <= bit_detail;
      else record_beats_q[1] <= symbol_detail;
      state_next_q <= state_step;
      out_update_q <= held_update_q;

      // a move carries only its own delta, because the loop repeats the last move's deltas
      if (move_step) begin
        out_update_q.ctl.sync_toggle <= !held_update_q.ctl.sync_toggle;
        out_update_q.ctl.epoch_delta <= EPOCH_W'(misalign);
        out_update_q.ctl.sec_delta   <= '0;
      end
      if (sec_event) begin
        out_update_q.ctl.sync_toggle <= !held_update_q.ctl.sync_toggle;
        out_update_q.ctl.epoch_delta <= '0;
        out_update_q.ctl.sec_delta <= '0;
        out_update_q.ctl.sec_delta[CODE_LOBE0_PILOT] <= SEC_LEN_W'(state_q.sec_hyp);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_pending_q <= 1'b0;
    end else if (phase_q == SYNC_STEP) begin
      record_pending_q <= event_step || symbol_step || sec_event;
    end else if (record.valid && record.ready && record.last) begin
      record_pending_q <= 1'b0;
    end
  end

  // update and record offered together
  logic beat_q;
  logic update_sent_q;
  logic update_done;
  logic record_done;

  assign update.valid = rst_n && phase_q == SYNC_OFFER && !update_sent_q;
  assign update.update = out_update_q;

  assign record.valid = rst_n && phase_q == SYNC_OFFER && record_pending_q;
  assign record.last = beat_q;
  assign record.ring = RING_SYM;
  assign record.data = record_beats_q[beat_q];

  assign update_done = update_sent_q || (update.valid && update.ready);
  assign record_done = !record_pending_q || (record.valid && record.ready && record.last);
  assign release_update = phase_q == SYNC_OFFER && update_done && record_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
      update_sent_q <= 1'b0;
    end else begin
      if (record.valid && record.ready) beat_q <= !beat_q;
      if (release_update) update_sent_q <= 1'b0;
      else if (update.valid && update.ready) update_sent_q <= 1'b1;
    end
  end

endmodule
