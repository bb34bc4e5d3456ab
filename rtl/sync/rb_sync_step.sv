module rb_sync_step
  import rb_pkg::*;
  import rb_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the update held by the unit and its paired set
    input logic                         read,
    input logic                         from_set,
    input logic      [        CH_W-1:0] update_ch,
    input logic      [       GEN_W-1:0] update_gen,
    // verilator lint_off UNUSEDSIGNAL
    // the update names the set's channel, and the state word has spare bits
    input sync_set_t                    set,
    input logic                         seen,
    input logic      [SYNC_STATE_W-1:0] state_word,
    // verilator lint_on UNUSEDSIGNAL

    // window buffers and results of the search engine
    output logic                              win_read,
    output logic                              win_write,
    output logic                              win_buffer,
    output logic            [SEC_WIN_MAX-1:0] win_wdata,
    input  logic            [SEC_WIN_MAX-1:0] win_rdata,
    output logic                              result_lookup,
    input  logic                              result_valid,
    input  search_result_t                    result,
    output logic                              request_valid,
    output search_request_t                   request,
    output logic                              drop,
    output logic                              consume,

    // outcome, held from done until the next update's step
    output logic                            done,
    output logic                            write_state,
    output logic         [SYNC_STATE_W-1:0] state_next_word,
    output logic                            move_epoch,
    output logic         [  SYNC_POS_W-1:0] move_delta,
    output logic                            move_sec,
    output logic         [   SEC_IDX_W-1:0] move_hypothesis,
    output sync_output_t                    out
);

  logic decode_q;
  logic prepare_q;
  logic step_q;
  logic done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_q  <= 1'b0;
      prepare_q <= 1'b0;
      step_q    <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      decode_q  <= read;
      prepare_q <= decode_q;
      step_q    <= prepare_q;
      done_q    <= step_q;
    end
  end

  assign done = done_q;

  // symbol lengths, 0 meaning 32
  logic [N_LOBES-1:0][SYNC_LEN_W-1:0] sym_len;
  logic [N_LOBES-1:0][SYNC_DATA_POS_W-1:0] data_pos;

  assign sym_len[0] = {set.settings.len0 == '0, set.settings.len0};
  assign sym_len[1] = {set.settings.len1 == '0, set.settings.len1};

  always_comb begin
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      data_pos[lobe] = SYNC_DATA_POS_W'(set.data_idx[lobe]) + 1'b1;
    end
  end

  // read stage: state word, generation and settings compare, upper half of the data positions
  localparam int unsigned DataHighW = SYNC_DATA_POS_W / 2;
  localparam int unsigned DataLowW = SYNC_DATA_POS_W - DataHighW;

  sync_state_t state_read;
  sync_state_t state_q;
  logic current_q;
  logic changed_q;
  logic first_set_q;
  logic [N_LOBES-1:0][SYNC_LEN_W-1:0] data_high;
  logic [N_LOBES-1:0][SYNC_LEN_W-1:0] data_high_q;
  logic [EPOCH_W-1:0] length;
  logic [SYNC_ADVANCE_W-1:0] advance;
  logic [SYNC_ADVANCE_W-1:0] advance_q;

  assign state_read = sync_state_t'(state_word[$bits(sync_state_t)-1:0]);

  for (genvar lobe = 0; lobe < N_LOBES; lobe++) begin : g_data_high
    rb_sync_remainder #(
        .VALUE_W  (DataHighW),
        .MODULUS_W(SYNC_LEN_W)
    ) u_high (
        .rest_in('0),
        .value  (data_pos[lobe][SYNC_DATA_POS_W-1:DataLowW]),
        .modulus(sym_len[lobe]),
        .rest   (data_high[lobe])
    );
  end

  // the bit position advances by the set's epochs, less the delta of a move that ends
  assign length = set.int_len == '0 ? EPOCH_W'(1) : set.int_len;

  always_comb begin
    advance = SYNC_ADVANCE_W'(state_read.pos) + SYNC_ADVANCE_W'(length);
    if (state_read.moving && set.sync_applied)
      advance = advance - SYNC_ADVANCE_W'(state_read.delta);
  end

  always_ff @(posedge clk) begin
    if (read) begin
      state_q <= state_read;
      advance_q <= advance;
      current_q <= from_set && seen && state_read.gen == set.gen;
      changed_q <= state_read.configured && state_read.settings != set.settings;
      first_set_q <= !state_read.configured;
      data_high_q <= data_high;
    end
  end

  // decode stage: the state as the set finds it after a settings change
  sync_state_t state_eff;
  logic changed;
  logic first_set;
  logic one_epoch;
  logic ends;
  logic moving_after;
  logic searching;
  logic window_ok;
  logic hist_on;
  logic hist_mode;
  logic aligned_on;
  logic two_streams;
  // verilator lint_off UNUSEDSIGNAL
  // a bit position is below 32
  logic [SYNC_LEN_W-1:0] hist_pos;
  // verilator lint_on UNUSEDSIGNAL
  logic [N_LOBES-1:0][SYNC_LEN_W-1:0] data_pos_rest;
  logic [SYNC_BINS-1:0][SYNC_BIN_W-1:0] histogram;

  assign changed   = current_q && changed_q;
  assign first_set = current_q && first_set_q;

  always_comb begin
    state_eff = state_q;
    if (changed) begin
      state_eff = '0;
      state_eff.gen = state_q.gen;
      state_eff.seq = state_q.seq;
      state_eff.moving = state_q.moving;
      state_eff.delta = state_q.delta;
    end
    if (changed || first_set) begin
      state_eff.settings   = set.settings;
      state_eff.configured = 1'b1;
    end

    one_epoch = set.int_len <= EPOCH_W'(1);
    ends = state_eff.moving && set.sync_applied;
    moving_after = state_eff.moving && !set.sync_applied;
    searching = set.settings.sec_search && !state_eff.sec_locked && set.sec_len >= SEC_LEN_W'(2);
    window_ok = !moving_after && one_epoch && SEC_LEN_W'(set.sec_idx) < set.sec_len;
    hist_mode = set.settings.mode == SYM_HISTOGRAM;
    hist_on = hist_mode && sym_len[0] >= SYNC_LEN_W'(2) && !searching;
    aligned_on = set.settings.mode == SYM_SECONDARY && !searching &&
        (state_eff.sec_locked || !set.settings.sec_search);
    two_streams = set.split && set.settings.lobes && set.settings.mode == SYM_SECONDARY;
    histogram = state_eff.shared;
  end

  rb_sync_remainder #(
      .VALUE_W  (SYNC_ADVANCE_W),
      .MODULUS_W(SYNC_LEN_W)
  ) u_hist_pos (
      .rest_in('0),
      .value  (advance_q),
      .modulus(sym_len[0]),
      .rest   (hist_pos)
  );

  for (genvar lobe = 0; lobe < N_LOBES; lobe++) begin : g_data_low
    rb_sync_remainder #(
        .VALUE_W  (DataLowW),
        .MODULUS_W(SYNC_LEN_W)
    ) u_low (
        .rest_in(data_high_q[lobe]),
        .value  (data_pos[lobe][DataLowW-1:0]),
        .modulus(sym_len[lobe]),
        .rest   (data_pos_rest[lobe])
    );
  end

  // the open window word is read here and arrives in the prepare stage
  assign win_read = decode_q && current_q && searching;
  assign result_lookup = read;

  sync_state_t state_d_q;
  logic changed_d_q;
  logic [EPOCH_W-1:0] length_d_q;
  logic one_epoch_d_q;
  logic ends_d_q;
  logic moving_after_d_q;
  logic searching_d_q;
  logic window_ok_d_q;
  logic hist_on_d_q;
  logic hist_mode_d_q;
  logic aligned_on_d_q;
  logic two_streams_d_q;
  logic [SYNC_POS_W-1:0] hist_pos_d_q;
  logic [N_LOBES-1:0][SYNC_POS_W-1:0] data_rest_d_q;
  logic [SYNC_BIN_W-1:0] bin_d_q;
  logic result_valid_d_q;
  search_result_t result_d_q;

  always_ff @(posedge clk) begin
    if (decode_q) begin
      state_d_q <= state_eff;
      changed_d_q <= changed;
      length_d_q <= length;
      one_epoch_d_q <= one_epoch;
      ends_d_q <= ends;
      moving_after_d_q <= moving_after;
      searching_d_q <= searching;
      window_ok_d_q <= window_ok;
      hist_on_d_q <= hist_on;
      hist_mode_d_q <= hist_mode;
      aligned_on_d_q <= aligned_on;
      two_streams_d_q <= two_streams;
      hist_pos_d_q <= SYNC_POS_W'(hist_pos);
      for (int lobe = 0; lobe < N_LOBES; lobe++) begin
        data_rest_d_q[lobe] <= SYNC_POS_W'(data_pos_rest[lobe]);
      end
      bin_d_q <= histogram[state_eff.pos];
      result_valid_d_q <= result_valid;
      result_d_q <= result;
    end
  end

  // prepare stage: grid remainder, lock, window, histogram and sums
  // verilator lint_off UNUSEDSIGNAL
  // the sums alone, and a grid remainder below 32
  sync_sums_t sums;
  logic [SYNC_POS_W-1:0] grid_pos;
  logic [EPOCH_W-1:0] grid_rest;
  // verilator lint_on UNUSEDSIGNAL
  logic lock;
  logic window_set;
  logic sign;
  logic change;
  logic [SYNC_BIN_W-1:0] bin_next;
  logic [SYNC_TOTAL_W-1:0] total_next;
  logic [SYM_WIN_W-1:0] win_count;
  logic win;
  logic [SYNC_POS_W-1:0] pos_next;
  logic [SEC_WIN_COUNT_W-1:0] count_start;
  logic [SEC_IDX_W-1:0] first_next;
  logic [SEC_IDX_W-1:0] next_index;
  logic [SEC_WIN_COUNT_W-1:0] window_size;
  logic complete;
  sym_sum_t data0_value;
  sym_sum_t pilot_sum;
  sym_sum_t data0_sum;
  sym_sum_t data1_sum;

  assign grid_pos = hist_mode_d_q ? hist_pos_d_q : data_rest_d_q[0];

  rb_sync_remainder #(
      .VALUE_W  (SYNC_POS_W),
      .MODULUS_W(EPOCH_W)
  ) u_grid (
      .rest_in('0),
      .value  (grid_pos),
      .modulus(length_d_q),
      .rest   (grid_rest)
  );

  always_comb begin
    sums = sync_sums_t'(state_d_q.shared);

    lock = searching_d_q && !moving_after_d_q && !changed_d_q && result_valid_d_q &&
        result_d_q.gen == set.gen;
    window_set = searching_d_q && window_ok_d_q && !lock;

    sign = set.sym_p < 0;
    change = state_d_q.prev_valid && sign != state_d_q.prev_sign;
    bin_next = change && bin_d_q != '1 ? bin_d_q + 1'b1 : bin_d_q;
    total_next = change && state_d_q.total != '1 ? state_d_q.total + 1'b1 : state_d_q.total;
    win_count = set.settings.bit_win == '0 ? SYM_WIN_W'(1) : set.settings.bit_win;
    win = bin_next >= SYNC_BIN_W'(win_count) &&
        (SYNC_TOTAL_W + 1)'({bin_next, 1'b0}) > (SYNC_TOTAL_W + 1)'(total_next);
    pos_next = SYNC_LEN_W'(state_d_q.pos) == sym_len[0] - 1'b1 ? '0 : state_d_q.pos + 1'b1;

    count_start = state_d_q.window.count != '0 && set.sec_idx != state_d_q.window.next ? '0 :
        state_d_q.window.count;
    first_next = count_start == '0 ? set.sec_idx : state_d_q.window.first;
    next_index = SEC_LEN_W'(set.sec_idx) + 1'b1 == set.sec_len ? '0 : set.sec_idx + 1'b1;
    window_size = set.settings.sec_win == '0 ? SEC_WIN_COUNT_W'(SEC_WIN_MAX) :
        SEC_WIN_COUNT_W'(set.settings.sec_win) * SEC_WIN_COUNT_W'(SEC_WIN_UNIT);
    complete = count_start + 1'b1 == window_size;

    data0_value = two_streams_d_q ? SYM_SUM_W'(set.sym_dp0) : SYM_SUM_W'(set.sym_dp);
    pilot_sum = sums.pilot + SYM_SUM_W'(set.sym_p);
    data0_sum = sums.data0 + data0_value;
    data1_sum = sums.data1 + SYM_SUM_W'(set.sym_dp1);
  end

  sync_state_t state_p_q;
  logic changed_p_q;
  logic [EPOCH_W-1:0] length_p_q;
  logic one_epoch_p_q;
  logic ends_p_q;
  logic moving_after_p_q;
  logic searching_p_q;
  logic hist_on_p_q;
  logic hist_mode_p_q;
  logic aligned_on_p_q;
  logic two_streams_p_q;
  logic [SYNC_POS_W-1:0] hist_pos_p_q;
  logic [N_LOBES-1:0][SYNC_POS_W-1:0] data_rest_p_q;
  logic [SYNC_POS_W-1:0] grid_rest_p_q;
  logic lock_p_q;
  logic window_set_p_q;
  search_result_t result_p_q;
  logic sign_p_q;
  logic [SYNC_BIN_W-1:0] bin_next_p_q;
  logic [SYNC_TOTAL_W-1:0] total_next_p_q;
  logic win_p_q;
  logic [SYNC_POS_W-1:0] pos_next_p_q;
  logic [SEC_WIN_COUNT_W-1:0] count_start_p_q;
  logic [SEC_IDX_W-1:0] first_next_p_q;
  logic [SEC_IDX_W-1:0] next_index_p_q;
  logic [SEC_WIN_COUNT_W-1:0] window_size_p_q;
  logic complete_p_q;
  sym_sum_t pilot_sum_p_q;
  sym_sum_t data0_sum_p_q;
  sym_sum_t data1_sum_p_q;
  logic [SEC_WIN_MAX-1:0] win_word_q;

  always_ff @(posedge clk) begin
    if (prepare_q) begin
      state_p_q <= state_d_q;
      changed_p_q <= changed_d_q;
      length_p_q <= length_d_q;
      one_epoch_p_q <= one_epoch_d_q;
      ends_p_q <= ends_d_q;
      moving_after_p_q <= moving_after_d_q;
      searching_p_q <= searching_d_q;
      hist_on_p_q <= hist_on_d_q;
      hist_mode_p_q <= hist_mode_d_q;
      aligned_on_p_q <= aligned_on_d_q;
      two_streams_p_q <= two_streams_d_q;
      hist_pos_p_q <= hist_pos_d_q;
      data_rest_p_q <= data_rest_d_q;
      grid_rest_p_q <= SYNC_POS_W'(grid_rest);
      lock_p_q <= lock;
      window_set_p_q <= window_set;
      result_p_q <= result_d_q;
      sign_p_q <= sign;
      bin_next_p_q <= bin_next;
      total_next_p_q <= total_next;
      win_p_q <= win;
      pos_next_p_q <= pos_next;
      count_start_p_q <= count_start;
      first_next_p_q <= first_next;
      next_index_p_q <= next_index;
      window_size_p_q <= window_size;
      complete_p_q <= complete;
      pilot_sum_p_q <= pilot_sum;
      data0_sum_p_q <= data0_sum;
      data1_sum_p_q <= data1_sum;
      win_word_q <= win_rdata;
    end
  end

  // step stage: engine side effects now, the rest registered for the offer
  localparam int unsigned WinBitW = $clog2(SEC_WIN_MAX);

  logic current_step;
  logic window_step;

  assign current_step = from_set && current_q;
  assign window_step  = step_q && current_step && searching_p_q && window_set_p_q;

  always_comb begin
    win_wdata = win_word_q;
    win_wdata[count_start_p_q[WinBitW-1:0]] = set.sym_p0 < 0;
  end

  assign win_write = window_step;
  assign win_buffer = win_read ? state_eff.window.open : state_p_q.window.open;
  assign request_valid = window_step && complete_p_q;
  assign drop = step_q && (!from_set || current_step && changed_p_q);
  assign consume = step_q && current_step && searching_p_q && lock_p_q;

  always_comb begin
    request = '0;
    request.ch = update_ch;
    request.gen = state_p_q.gen;
    request.buffer = state_p_q.window.open;
    request.first = first_next_p_q;
    request.base = set.sec_base;
    request.len = set.sec_len;
    request.magnitude = !set.four_quad;
    request.window = window_size_p_q;
  end

  sync_state_t state_next;
  sync_sums_t sums_step;
  sync_sums_t sums_next;
  sync_output_t out_next;
  logic [N_LOBES-1:0] complete_symbol;
  logic event_bit;
  logic event_sec;
  logic move_epoch_next;
  logic [SEQ_W-1:0] records;

  always_comb begin
    sums_step = sync_sums_t'(state_p_q.shared);
    sums_next = sums_step;
    state_next = state_p_q;
    state_next.moving = moving_after_p_q;
    complete_symbol = '0;
    event_bit = 1'b0;
    event_sec = 1'b0;
    move_epoch_next = 1'b0;

    if (!from_set) begin
      state_next = '0;
      state_next.gen = update_gen;
    end else if (!current_q) begin
      state_next = state_p_q;
    end else if (searching_p_q) begin
      if (lock_p_q) begin
        event_sec = 1'b1;
        state_next.sec_locked = 1'b1;
        state_next.moving = 1'b1;
        state_next.delta = '0;
        state_next.window.count = '0;
      end else if (window_set_p_q) begin
        state_next.window.first = first_next_p_q;
        state_next.window.next  = next_index_p_q;
        state_next.window.count = count_start_p_q + 1'b1;
        if (complete_p_q) begin
          state_next.window.count = '0;
          state_next.window.open  = !state_p_q.window.open;
        end
      end else begin
        state_next.window.count = '0;
      end
    end else if (hist_on_p_q && !state_p_q.bit_locked) begin
      if (!one_epoch_p_q) begin
        state_next.prev_valid = 1'b0;
      end else begin
        state_next.total = total_next_p_q;
        state_next.shared[state_p_q.pos*SYNC_BIN_W+:SYNC_BIN_W] = bin_next_p_q;
        if (win_p_q) begin
          event_bit = 1'b1;
          state_next.bit_locked = 1'b1;
          state_next.pos = SYNC_POS_W'(1);
          sums_next = '0;
          sums_next.pilot = SYM_SUM_W'(set.sym_p);
          sums_next.data0 = SYM_SUM_W'(set.sym_dp);
          state_next.shared = sums_next;
        end else begin
          state_next.pos = pos_next_p_q;
          state_next.prev_sign = sign_p_q;
          state_next.prev_valid = 1'b1;
        end
      end
    end else if (hist_on_p_q) begin
      state_next.pos  = hist_pos_p_q;
      sums_next.pilot = pilot_sum_p_q;
      sums_next.data0 = data0_sum_p_q;
      if (hist_pos_p_q == '0) begin
        complete_symbol[0] = 1'b1;
      end else if (length_p_q != EPOCH_W'(1) && !moving_after_p_q && grid_rest_p_q != '0) begin
        move_epoch_next = 1'b1;
      end
      if (complete_symbol[0] || move_epoch_next) begin
        sums_next.pilot   = '0;
        sums_next.data0   = '0;
        state_next.first0 = set.index;
      end
      state_next.shared = sums_next;
    end else if (aligned_on_p_q && !moving_after_p_q) begin
      if (grid_rest_p_q != '0) begin
        move_epoch_next = 1'b1;
        sums_next.open0 = 1'b0;
        sums_next.open1 = 1'b0;
      end else begin
        if (sums_step.open0 && !ends_p_q) begin
          sums_next.pilot = pilot_sum_p_q;
          sums_next.data0 = data0_sum_p_q;
        end
        if (data_rest_p_q[0] == '0) begin
          complete_symbol[0] = sums_step.open0;
          sums_next.open0 = 1'b1;
          sums_next.pilot = '0;
          sums_next.data0 = '0;
          state_next.first0 = set.index;
        end
        if (two_streams_p_q) begin
          if (sums_step.open1 && !ends_p_q) sums_next.data1 = data1_sum_p_q;
          if (data_rest_p_q[1] == '0) begin
            complete_symbol[1] = sums_step.open1;
            sums_next.open1 = 1'b1;
            sums_next.data1 = '0;
            sums_next.first1 = set.index;
          end
        end
      end
      state_next.shared = sums_next;
    end

    if (move_epoch_next) begin
      state_next.moving = 1'b1;
      state_next.delta  = grid_rest_p_q;
    end

    // before the bit lock the first sample field keeps the last set's boundary, which
    // starts the bit of the winning set
    if (from_set && current_q && hist_mode_p_q && !state_next.bit_locked) begin
      state_next.first0 = set.index;
    end

    // records and link items, in the order event, stream 0, stream 1
    out_next = '0;
    out_next.ch = update_ch;
    out_next.gen = from_set ? state_p_q.gen : update_gen;
    out_next.index = set.index;
    out_next.seq = state_p_q.seq;
    out_next.flush = !from_set || current_q && changed_p_q;
    out_next.event_on = event_bit || event_sec;
    out_next.event_data.sec = event_sec;
    out_next.event_data.pos = state_p_q.pos;
    out_next.event_data.bin = bin_next_p_q;
    out_next.event_data.total = total_next_p_q;
    out_next.event_data.result = result_p_q;
    out_next.event_data.len = set.sec_len;
    out_next.event_data.window = window_size_p_q;
    if (hist_mode_p_q) out_next.locked = state_next.bit_locked;
    else if (set.settings.mode == SYM_SECONDARY) begin
      out_next.locked = state_next.sec_locked || !set.settings.sec_search;
    end
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      out_next.symbol[lobe].sec_idx = set.sec_idx;
      out_next.symbol[lobe].polarity = set.settings.mode == SYM_SECONDARY && set.four_quad;
      out_next.symbol[lobe].len = sym_len[lobe];
    end
    out_next.symbol[0].index = state_p_q.first0;
    out_next.symbol[0].pilot = pilot_sum_p_q;
    out_next.symbol[0].data = data0_sum_p_q;
    out_next.symbol[0].value = set.data_en ? data0_sum_p_q : pilot_sum_p_q;
    out_next.symbol[1].index = sums_step.first1;
    out_next.symbol[1].data = data1_sum_p_q;
    out_next.symbol[1].value = set.data_en ? data1_sum_p_q : '0;
    out_next.symbol_on = complete_symbol;
    out_next.record_on = out_next.symbol_on & {N_LOBES{set.settings.out}};

    records = SEQ_W'(out_next.event_on) + SEQ_W'(out_next.record_on[0]) +
        SEQ_W'(out_next.record_on[1]);
    state_next.seq = state_next.seq + records;
  end

  always_ff @(posedge clk) begin
    if (step_q) begin
      write_state <= !from_set || current_q;
      state_next_word <= SYNC_STATE_W'(state_next);
      move_epoch <= move_epoch_next;
      move_delta <= grid_rest_p_q;
      move_sec <= event_sec;
      move_hypothesis <= result_p_q.hypothesis;
      out <= out_next;
    end
  end

endmodule
