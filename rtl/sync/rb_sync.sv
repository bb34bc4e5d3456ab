module rb_sync
  import rb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    rb_disc_if.monitor disc,
    rb_nco_update_if.sched loop_update,
    rb_nco_update_if.loop update,
    rb_record_if.source record,
    rb_sec_rd_if.sync sec_rd,
    input logic [5:0] bit_epochs,
    input logic [4:0] bit_win,
    input logic symbols_on,
    input logic sec_on
);

  localparam int Bins = 32;
  localparam int BinW = 5;
  localparam int SumW = 24;
  localparam int StateWidth = 320;
  localparam int StateDepth = MAX_CHANNELS;
  localparam int IndexW = 42;

  typedef struct packed {
    logic                      sec_locked;
    logic [SEC_IDX_W-1:0]      sec_hyp;
    logic [SEC_LEN_W-1:0]      sec_agree;
    logic [SEC_LEN_W-1:0]      sec_count;
    logic [SEQ_W-1:0]          seq;
    logic                      moving;
    logic [4:0]                delta;
    logic signed [SumW-1:0]    sum_data;
    logic signed [SumW-1:0]    sum_pilot;
    logic                      locked;
    logic                      prev_valid;
    logic                      prev_sign;
    logic [4:0]                pos;
    logic [7:0]                total;
    logic [Bins-1:0][BinW-1:0] histogram;
    logic [GEN_W-1:0]          gen;
  } sync_state_t;

  typedef struct packed {
    logic [CH_W-1:0]          ch;
    logic [GEN_W-1:0]         gen;
    logic [IndexW-1:0]        index;
    logic signed [DISC_W-1:0] sym_p;
    logic signed [DISC_W-1:0] sym_dp;
    logic                     sync_applied;
    logic [EPOCH_W-1:0]       int_len;
    logic [SEC_IDX_W-1:0]     sec_base;
    logic [SEC_LEN_W-1:0]     sec_len;
    logic [SEC_IDX_W-1:0]     sec_idx;
  } set_t;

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
          sync_applied: disc.disc.sync_applied,
          int_len: disc.disc.int_len,
          sec_base: disc.disc.sec_base,
          sec_len: disc.disc.sec_len,
          sec_idx: disc.disc.sec_idx
      };
    end
  end

  // take one update at a time
  typedef enum logic [3:0] {
    SYNC_IDLE      = 4'd0,
    SYNC_READ      = 4'd1,
    SYNC_POS       = 4'd2,
    SYNC_ASK_LANE  = 4'd3,
    SYNC_WAIT_LANE = 4'd4,
    SYNC_ASK_HYP   = 4'd5,
    SYNC_WAIT_HYP  = 4'd6,
    SYNC_STEP      = 4'd7,
    SYNC_OFFER     = 4'd8
  } sync_phase_t;

  sync_phase_t phase_q;
  logic search;
  nco_update_t held_update_q;
  logic from_set_q;
  // verilator lint_off UNUSEDSIGNAL
  // the set's channel is kept for the pairing check
  set_t set_q;
  // verilator lint_on UNUSEDSIGNAL
  logic update_done;
  logic record_done;
  logic release_update;

  assign loop_update.ready = rst_n && phase_q == SYNC_IDLE;
  assign update_taken = loop_update.valid && loop_update.ready;

  logic [5:0] bit_epochs_q;
  logic [4:0] bit_win_q;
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
        SYNC_IDLE:      if (update_taken) phase_q <= SYNC_READ;
        SYNC_READ:      phase_q <= SYNC_POS;
        SYNC_POS:       phase_q <= search ? SYNC_ASK_LANE : SYNC_STEP;
        SYNC_ASK_LANE:  if (sec_rd.ready) phase_q <= SYNC_WAIT_LANE;
        SYNC_WAIT_LANE: if (sec_rd.resp_valid) phase_q <= SYNC_ASK_HYP;
        SYNC_ASK_HYP:   if (sec_rd.ready) phase_q <= SYNC_WAIT_HYP;
        SYNC_WAIT_HYP:  if (sec_rd.resp_valid) phase_q <= SYNC_STEP;
        SYNC_STEP:      phase_q <= SYNC_OFFER;
        default:        if (release_update) phase_q <= SYNC_IDLE;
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
  logic current_q;

  always_ff @(posedge clk) begin
    if (phase_q == SYNC_READ) begin
      state_q   <= sync_state_t'(ram_rdata[$bits(sync_state_t)-1:0]);
      current_q <= seen_q[held_update_q.ch] && ram_rdata[GEN_W-1:0] == set_q.gen;
    end
  end

  // remainder by restoring subtraction, modulus 1 to 32
  function automatic logic [4:0] remainder(input logic [8:0] value, input logic [5:0] modulus);
    logic [9:0] rest;
    rest = '0;
    for (int index = 8; index >= 0; index--) begin
      rest = {rest[8:0], value[index]};
      if (rest >= 10'(modulus)) rest = rest - 10'(modulus);
    end
    return rest[4:0];
  endfunction

  // position stage: the bit position of this dump's boundary
  logic [5:0] epochs;
  logic [EPOCH_W-1:0] length;
  logic [8:0] advance;
  logic [4:0] boundary_q;

  always_comb begin
    epochs  = bit_epochs_q > 6'd32 ? 6'd32 : bit_epochs_q;
    length  = set_q.int_len == '0 ? EPOCH_W'(1) : set_q.int_len;
    advance = 9'(state_q.pos) + 9'(length);
    if (state_q.moving && set_q.sync_applied) advance = advance - 9'(state_q.delta);
  end

  always_ff @(posedge clk) begin
    if (phase_q == SYNC_POS) boundary_q <= remainder(advance, epochs < 6'd2 ? 6'd1 : epochs);
  end

  // secondary-code search: the chips at the lane's index and at the hypothesis
  logic search_q;
  logic [SEC_LEN_W:0] hyp_index;
  // base plus index stays below the 2,048 bits of a channel, which the commit check ensures
  logic [SEC_IDX_W-1:0] lane_bit_q;
  logic [SEC_IDX_W-1:0] hyp_bit_q;
  logic lane_chip_q;
  logic hyp_chip_q;

  always_comb begin
    search = from_set_q && current_q && sec_on_q && !state_q.sec_locked &&
        set_q.int_len == EPOCH_W'(1) && set_q.sec_len >= SEC_LEN_W'(2) &&
        SEC_LEN_W'(set_q.sec_idx) < set_q.sec_len;
    hyp_index = (SEC_LEN_W + 1)'(set_q.sec_idx) + (SEC_LEN_W + 1)'(state_q.sec_hyp);
    if (hyp_index >= (SEC_LEN_W + 1)'(set_q.sec_len)) begin
      hyp_index = hyp_index - (SEC_LEN_W + 1)'(set_q.sec_len);
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == SYNC_POS) begin
      search_q   <= search;
      lane_bit_q <= set_q.sec_base + set_q.sec_idx;
      hyp_bit_q  <= set_q.sec_base + SEC_IDX_W'(hyp_index);
    end
    if (phase_q == SYNC_WAIT_LANE && sec_rd.resp_valid) begin
      lane_chip_q <= sec_rd.resp_data[lane_bit_q[7:0]];
    end
    if (phase_q == SYNC_WAIT_HYP && sec_rd.resp_valid)
      hyp_chip_q <= sec_rd.resp_data[hyp_bit_q[7:0]];
  end

  assign sec_rd.valid = rst_n && (phase_q == SYNC_ASK_LANE || phase_q == SYNC_ASK_HYP);
  assign sec_rd.ch = held_update_q.ch;
  assign sec_rd.word = phase_q == SYNC_ASK_HYP ? hyp_bit_q[10:8] : lane_bit_q[10:8];

  // bit synchronization step
  logic [BinW-1:0] win_count;
  logic enabled;
  logic [4:0] position;
  logic sign;
  logic change;
  logic [BinW-1:0] bin_next;
  logic [7:0] total_next;
  logic win;
  logic [5:0] grid;
  logic [4:0] misalign;
  logic moving_next;
  sync_state_t state_step;
  logic event_step;
  logic symbol_step;
  logic move_step;
  logic sec_event;
  logic agree;
  logic [SEC_LEN_W-1:0] agree_next;
  logic [SEC_LEN_W-1:0] sec_count_next;
  logic [SEC_LEN_W-1:0] tolerance;

  always_comb begin
    win_count = bit_win_q == '0 ? BinW'(1) : bit_win_q;
    enabled = epochs >= 6'd2;
    position = 6'(state_q.pos) >= epochs ? '0 : state_q.pos;
    sign = set_q.sym_p < 0;
    change = state_q.prev_valid && sign != state_q.prev_sign;
    bin_next = change && state_q.histogram[position] != '1 ? state_q.histogram[position] + 1'b1 :
        state_q.histogram[position];
    total_next = change && state_q.total != '1 ? state_q.total + 1'b1 : state_q.total;
    win = 8'(bin_next) >= 8'(win_count) && {3'b0, bin_next, 1'b0} > {1'b0, total_next};
    grid = 9'(length) < 9'(epochs) ? 6'(length) : epochs;
    misalign = remainder(9'(boundary_q), grid == '0 ? 6'd1 : grid);
    moving_next = state_q.moving && !set_q.sync_applied;

    agree = (sign ^ lane_chip_q) == hyp_chip_q;
    agree_next = state_q.sec_agree + SEC_LEN_W'(agree);
    sec_count_next = state_q.sec_count + 1'b1;
    tolerance = set_q.sec_len >> 3;

    state_step = state_q;
    event_step = 1'b0;
    symbol_step = 1'b0;
    move_step = 1'b0;
    sec_event = 1'b0;
    if (!from_set_q) begin
      state_step = '0;
      state_step.gen = held_update_q.gen;
    end else if (search_q) begin
      state_step.sec_agree = agree_next;
      state_step.sec_count = sec_count_next;
      if (sec_count_next >= set_q.sec_len) begin
        if (agree_next >= set_q.sec_len - tolerance) begin
          sec_event = 1'b1;
          state_step.sec_locked = 1'b1;
          state_step.seq = state_q.seq + 1'b1;
        end else begin
          state_step.sec_hyp = SEC_LEN_W'(state_q.sec_hyp) + 1'b1 >= set_q.sec_len ? '0 :
              state_q.sec_hyp + 1'b1;
          state_step.sec_agree = '0;
          state_step.sec_count = '0;
        end
      end
    end else if (current_q && enabled && !state_q.locked && length != EPOCH_W'(1)) begin
      state_step.prev_valid = 1'b0;
    end else if (current_q && enabled && !state_q.locked) begin
      state_step.histogram[position] = bin_next;
      state_step.total = total_next;
      if (win) begin
        event_step = 1'b1;
        state_step.locked = 1'b1;
        state_step.sum_pilot = SumW'(set_q.sym_p);
        state_step.sum_data = SumW'(set_q.sym_dp);
        state_step.pos = 5'd1;
        state_step.seq = state_q.seq + 1'b1;
      end else begin
        state_step.pos = position == 5'(epochs - 6'd1) ? '0 : position + 1'b1;
        state_step.prev_sign = sign;
        state_step.prev_valid = 1'b1;
      end
    end else if (current_q && enabled) begin
      state_step.pos = boundary_q;
      state_step.moving = moving_next;
      state_step.sum_pilot = state_q.sum_pilot + SumW'(set_q.sym_p);
      state_step.sum_data = state_q.sum_data + SumW'(set_q.sym_dp);
      if (boundary_q == '0) begin
        symbol_step = symbols_on_q;
        state_step.sum_pilot = '0;
        state_step.sum_data = '0;
        if (symbols_on_q) state_step.seq = state_q.seq + 1'b1;
      end else if (length != EPOCH_W'(1) && !moving_next && misalign != '0) begin
        move_step = 1'b1;
        state_step.moving = 1'b1;
        state_step.delta = misalign;
        state_step.sum_pilot = '0;
        state_step.sum_data = '0;
      end
    end
  end

  // record of the step
  logic record_pending_q;
  logic [1:0][BEAT_W-1:0] record_beats_q;
  nco_update_t out_update_q;

  always_ff @(posedge clk) begin
    if (phase_q == SYNC_STEP) begin
      rec_header_t header;
      logic [BEAT_W-1:0] detail;
      header = '0;
      header.rec_type = REC_SYM;
      header.ch = held_update_q.ch;
      header.gen = held_update_q.gen;
      header.length_beats = 4'(SYM_BEATS);
      header.seq = state_q.seq;
      header.flags = {5'd0, sec_event, state_step.locked, event_step || sec_event};
      detail = '0;
      if (sec_event) begin
        detail[10:0]  = state_q.sec_hyp;
        detail[27:16] = agree_next;
        detail[43:32] = set_q.sec_len;
      end else if (event_step) begin
        detail[4:0]   = position;
        detail[28:24] = bin_next;
        detail[55:48] = total_next;
      end else begin
        detail[23:0]  = state_q.sum_pilot + SumW'(set_q.sym_p);
        detail[47:24] = state_q.sum_data + SumW'(set_q.sym_dp);
        detail[55:48] = 8'(epochs);
      end
      record_beats_q[0] <= {22'd0, set_q.index, header};
      record_beats_q[1] <= detail;
      state_next_q <= state_step;
      out_update_q <= held_update_q;
      if (move_step) begin
        out_update_q.ctl.sync_toggle <= !held_update_q.ctl.sync_toggle;
        out_update_q.ctl.epoch_delta <= EPOCH_W'(misalign);
      end
      if (sec_event) begin
        out_update_q.ctl.sync_toggle <= !held_update_q.ctl.sync_toggle;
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

  // offer the update and the record
  logic beat_q;
  logic update_sent_q;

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
