module rb_comb
  import rb_pkg::*;
#(
    parameter int LANES = 8,
    parameter int L1_CHANNELS = 48
) (
    input logic clk,
    input logic rst_n,
    rb_dump_if.comb dump[LANES],
    rb_disc_if.comb disc,
    rb_record_if.source record,
    rb_reg_if.unit regs,
    input e5_mode_t e5_mode,
    output logic [SYNC_TOL_W-1:0] sync_tol_signed,
    output logic [SYNC_TOL_W-1:0] sync_tol_magnitude
);

  localparam int Slots = 4;
  localparam int SlotW = $clog2(Slots);
  localparam int LaneW = LANES > 1 ? $clog2(LANES) : 1;
  // a take this many cycles after another puts its state read on that dump's state write
  localparam int StateClash = COMB_STAGE_WRITE - COMB_STAGE_READ;
  localparam int TakeGap = 4;

  // combiner registers
  localparam logic [REG_ADDR_W-1:0] RegSidebandCal = REG_ADDR_W'(0);
  localparam logic [REG_ADDR_W-1:0] RegSyncSearch = REG_ADDR_W'(1);
  localparam logic [REG_ADDR_W-1:0] RegCn0 = REG_ADDR_W'(2);
  localparam logic [SYNC_TOL_W-1:0] TolSignedReset = SYNC_TOL_W'(64);
  localparam logic [SYNC_TOL_W-1:0] TolMagnitudeReset = SYNC_TOL_W'(80);
  localparam int RegDataW = 32;
  localparam int ByteW = 8;
  localparam int BeatIndexW = $clog2(DUMP_BEATS);
  localparam int FlagsW = 8;

  // register word layouts
  typedef struct packed {
    logic [RegDataW-2*SYNC_TOL_W-1:0] reserved;
    logic [SYNC_TOL_W-1:0]            tol_magnitude;
    logic [SYNC_TOL_W-1:0]            tol_signed;
  } sync_word_t;

  typedef struct packed {
    logic [15:0]                reserved_high;
    logic [CN0_THRESHOLD_W-1:0] hysteresis;
    logic [3:0]                 reserved_low;
    logic [CN0_AVG_W-1:0]       avg_log2;
  } cn0_word_t;

  // record beat 1
  typedef struct packed {
    logic                     prev_valid;
    loop_mode_t               mode;
    logic                     code_lock;
    logic                     phase_lock;
    logic [CN0_W-1:0]         cn0;
    logic signed [DISC_W-1:0] sc_disc;
    logic signed [DISC_W-1:0] fll_disc;
    logic signed [DISC_W-1:0] pll_disc;
    logic signed [DISC_W-1:0] code_disc;
  } disc_fields_t;

  typedef struct packed {
    logic signed [SC_OFFSET_W-1:0]                      sc_offset;
    logic [BEAT_W-SC_OFFSET_W-$bits(disc_fields_t)-1:0] reserved;
    disc_fields_t                                       fields;
  } disc_beat_t;

  logic [ANGLE_W-1:0] sideband_cal_q;
  logic [SYNC_TOL_W-1:0] tol_signed_q;
  logic [SYNC_TOL_W-1:0] tol_magnitude_q;
  cn0_ctl_t cn0_ctl_q;
  logic reg_answer_q;
  logic reg_error_q;
  logic [RegDataW-1:0] reg_rdata_q;
  logic cal_hit;
  logic sync_hit;
  logic cn0_hit;
  sync_word_t sync_word;
  cn0_word_t cn0_word;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of a written word
  sync_word_t sync_write;
  cn0_word_t cn0_write;
  // verilator lint_on UNUSEDSIGNAL

  assign cal_hit = regs.req_addr == RegSidebandCal;
  assign sync_hit = regs.req_addr == RegSyncSearch;
  assign cn0_hit = regs.req_addr == RegCn0;
  assign sync_word = '{tol_magnitude: tol_magnitude_q, tol_signed: tol_signed_q, default: '0};
  assign cn0_word = '{
          hysteresis: cn0_ctl_q.hysteresis,
          avg_log2: cn0_ctl_q.avg_log2,
          default: '0
      };
  assign sync_write = regs.req_wdata;
  assign cn0_write = regs.req_wdata;
  assign regs.req_ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sideband_cal_q <= '0;
      tol_signed_q <= TolSignedReset;
      tol_magnitude_q <= TolMagnitudeReset;
      cn0_ctl_q <= '{hysteresis: '0, avg_log2: CN0_AVG_RESET};
      reg_answer_q <= 1'b0;
      reg_error_q <= 1'b0;
      reg_rdata_q <= '0;
    end else begin
      reg_answer_q <= regs.req_valid;
      if (regs.req_valid) begin
        reg_error_q <= !cal_hit && !sync_hit && !cn0_hit;
        if (regs.req_write) reg_rdata_q <= '0;
        else if (cal_hit) reg_rdata_q <= RegDataW'(sideband_cal_q);
        else if (sync_hit) reg_rdata_q <= sync_word;
        else if (cn0_hit) reg_rdata_q <= cn0_word;
        else reg_rdata_q <= '0;
        if (cal_hit && regs.req_write) begin
          for (int lane = 0; lane < ANGLE_W / ByteW; lane++) begin
            if (regs.req_wstrb[lane]) begin
              sideband_cal_q[ByteW*lane+:ByteW] <= regs.req_wdata[ByteW*lane+:ByteW];
            end
          end
        end
        if (sync_hit && regs.req_write) begin
          if (regs.req_wstrb[0]) tol_signed_q <= sync_write.tol_signed;
          if (regs.req_wstrb[1]) tol_magnitude_q <= sync_write.tol_magnitude;
        end
        if (cn0_hit && regs.req_write) begin
          if (regs.req_wstrb[0]) cn0_ctl_q.avg_log2 <= cn0_write.avg_log2;
          if (regs.req_wstrb[1]) cn0_ctl_q.hysteresis <= cn0_write.hysteresis;
        end
      end
    end
  end

  assign sync_tol_signed = tol_signed_q;
  assign sync_tol_magnitude = tol_magnitude_q;

  assign regs.resp_valid = reg_answer_q;
  assign regs.resp_err = reg_error_q;
  assign regs.resp_rdata = reg_rdata_q;

  typedef struct packed {
    logic [SEQ_W-1:0]         seq;
    logic signed [DISC_W-1:0] code_disc;
    logic signed [DISC_W-1:0] pll_disc;
    logic signed [DISC_W-1:0] fll_disc;
    logic signed [DISC_W-1:0] sc_disc;
    logic signed [DISC_W-1:0] sp_disc;
    logic [CN0_W-1:0]         cn0;
    logic                     phase_lock;
    logic                     code_lock;
    logic                     prev_valid;
  } result_t;

  // lane ports
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_ready;
  dump_t lane_dump[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_valid[lane] = dump[lane].valid;
    assign lane_dump[lane]  = dump[lane].dump;
    assign dump[lane].ready = lane_ready[lane];
  end

  // slot ring
  // the slots stay a packed array, because synthesis takes an unpacked array of this size for a
  // memory and refuses it without a macro
  dump_t [Slots-1:0] slot_dump_q;
  cn0_ctl_t slot_cn0_ctl_q[Slots];
  result_t slot_result_q[Slots];
  logic [Slots-1:0] slot_done_q;
  logic [SlotW:0] write_ptr_q;
  logic [SlotW:0] read_ptr_q;
  logic slots_full;
  logic accept_block;
  logic [StateClash-1:0] take_history_q;

  assign slots_full = (write_ptr_q ^ read_ptr_q) == {1'b1, {SlotW{1'b0}}};

  // round-robin pick
  logic [LaneW-1:0] next_lane_q;
  logic [LaneW-1:0] pick;
  logic pick_valid;
  logic take;

  always_comb begin
    pick = next_lane_q;
    pick_valid = 1'b0;
    for (int offset = LANES - 1; offset >= 0; offset--) begin
      logic [LaneW:0] candidate;
      candidate = {1'b0, next_lane_q} + (LaneW + 1)'(offset);
      if (candidate >= (LaneW + 1)'(LANES)) candidate = candidate - (LaneW + 1)'(LANES);
      if (lane_valid[candidate[LaneW-1:0]]) begin
        pick = candidate[LaneW-1:0];
        pick_valid = 1'b1;
      end
    end
    take = pick_valid && !slots_full && !accept_block && rst_n;
    lane_ready = '0;
    lane_ready[pick] = take;
  end

  dump_t taken;
  assign taken = lane_dump[pick];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_lane_q <= '0;
    end else if (take) begin
      next_lane_q <= int'(pick) == LANES - 1 ? '0 : pick + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      slot_dump_q[write_ptr_q[SlotW-1:0]] <= taken;
      slot_cn0_ctl_q[write_ptr_q[SlotW-1:0]] <= cn0_ctl_q;
    end
  end

  // takes are at least four cycles apart for the lobe rotations and never meet a state write
  assign accept_block = |take_history_q[TakeGap-2:0] || take_history_q[StateClash-1];

  always_ff @(posedge clk) begin
    if (!rst_n) take_history_q <= '0;
    else take_history_q <= {take_history_q[StateClash-2:0], take};
  end

  // lobe rotations
  logic sideband;
  logic [SlotW-1:0] split_read_slot;
  logic [SlotW-1:0] split_collect_slot;
  logic split_valid;
  logic [SlotW-1:0] split_slot;
  logic [COMB_SHIFT_W-1:0] split_shift;
  logic signed [COMB_SCALED_W-1:0] rotated[N_LOBES][3][2];
  logic signed [COMB_SCALED_W-1:0] prompt_sum[2];
  logic signed [COMB_SCALED_W-1:0] prompt_diff[2];
  logic signed [COMB_SCALED_W-1:0] data_sum;
  logic signed [COMB_SCALED_W-1:0] data_lobe[N_LOBES];

  assign sideband = int'(taken.ch) >= L1_CHANNELS && e5_mode == E5_SIDEBAND;

  rb_comb_split #(
      .SLOT_INDEX_W(SlotW)
  ) u_split (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (take),
      .in_slot        (write_ptr_q[SlotW-1:0]),
      .in_sc_offset   (taken.ctl.sc_offset),
      .in_lobe_ratio  (taken.lobe_ratio),
      .in_lobe_phase  (taken.cfg.lobe_phase),
      .in_calibration (sideband ? sideband_cal_q : '0),
      .read_slot      (split_read_slot),
      .read_sums      (slot_dump_q[split_read_slot].sums),
      .collect_slot   (split_collect_slot),
      .collect_quad   (slot_dump_q[split_collect_slot].sym.quad),
      .out_valid      (split_valid),
      .out_slot       (split_slot),
      .out_shift      (split_shift),
      .out_rotated    (rotated),
      .out_prompt_sum (prompt_sum),
      .out_prompt_diff(prompt_diff),
      .out_data_sum   (data_sum),
      .out_data_lobe  (data_lobe)
  );

  // scaled operands
  // verilator lint_off UNUSEDSIGNAL
  // the lane's code phase, flags and the loop-owned rates are not needed here
  dump_t calc_dump;
  // verilator lint_on UNUSEDSIGNAL
  logic calc_envelope;
  comb_op_t early_op[N_LOBES];
  comb_op_t prompt_op[N_LOBES];
  comb_op_t late_op[N_LOBES];
  comb_op_t very_early_op[N_LOBES];
  comb_op_t very_late_op[N_LOBES];
  comb_op_t coherent_op;
  comb_op_t quadrature_op;
  logic signed [COMB_OP_W-1:0] data_op;
  logic signed [COMB_OP_W-1:0] data_lobe_op[N_LOBES];

  function automatic comb_op_t raw_op(input csum_t sum);
    return '{q: COMB_OP_W'(sum.q), i: COMB_OP_W'(sum.i)};
  endfunction

  function automatic comb_op_t scaled_op(input logic signed [COMB_SCALED_W-1:0] value[2],
                                         input logic [COMB_SHIFT_W-1:0] shift);
    return '{q: COMB_OP_W'(value[1]) <<< shift, i: COMB_OP_W'(value[0]) <<< shift};
  endfunction

  assign calc_dump = slot_dump_q[split_slot];
  assign calc_envelope = calc_dump.split &&
      (calc_dump.ctl.mode == MODE_OPEN || calc_dump.ctl.mode == MODE_CODE_ONLY ||
       calc_dump.ctl.mode == MODE_FLL);

  always_comb begin
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      if (calc_dump.split) begin
        early_op[lobe] = scaled_op(rotated[1-lobe][0], split_shift);
        prompt_op[lobe] = scaled_op(rotated[1-lobe][1], split_shift);
        late_op[lobe] = scaled_op(rotated[1-lobe][2], split_shift);
        very_early_op[lobe] = raw_op(calc_dump.sums[1-lobe][TAP_VE]);
        very_late_op[lobe] = raw_op(calc_dump.sums[1-lobe][TAP_VL]);
      end else if (lobe == 0) begin
        early_op[lobe] = raw_op(calc_dump.sums[0][TAP_E]);
        prompt_op[lobe] = raw_op(calc_dump.sums[0][TAP_P]);
        late_op[lobe] = raw_op(calc_dump.sums[0][TAP_L]);
        very_early_op[lobe] = raw_op(calc_dump.sums[0][TAP_VE]);
        very_late_op[lobe] = raw_op(calc_dump.sums[0][TAP_VL]);
      end else begin
        early_op[lobe] = '0;
        prompt_op[lobe] = '0;
        late_op[lobe] = '0;
        very_early_op[lobe] = '0;
        very_late_op[lobe] = '0;
      end
    end
    if (calc_dump.split) begin
      coherent_op = scaled_op(prompt_sum, split_shift);
      quadrature_op = scaled_op(prompt_diff, split_shift);
      data_op = COMB_OP_W'(data_sum) <<< split_shift;
      for (int lobe = 0; lobe < N_LOBES; lobe++) begin
        data_lobe_op[lobe] = COMB_OP_W'(data_lobe[lobe]) <<< split_shift;
      end
    end else begin
      coherent_op = raw_op(calc_dump.sums[0][TAP_P]);
      quadrature_op = '0;
      data_op = calc_dump.sym.quad ? COMB_OP_W'(calc_dump.sums[0][TAP_DP].q) :
          COMB_OP_W'(calc_dump.sums[0][TAP_DP].i);
      for (int lobe = 0; lobe < N_LOBES; lobe++) data_lobe_op[lobe] = '0;
    end
  end

  // discriminators and detectors
  logic calc_valid;
  logic [SlotW-1:0] calc_slot;
  result_t calc_result;
  logic sym_valid;
  logic [SlotW-1:0] sym_slot;
  logic signed [DISC_W-1:0] sym_prompt;
  logic signed [DISC_W-1:0] sym_data;
  logic signed [DISC_W-1:0] sym_lobe0;
  logic signed [DISC_W-1:0] sym_data0;
  logic signed [DISC_W-1:0] sym_data1;
  logic signed [DISC_W-1:0] slot_sym_prompt_q[Slots];
  logic signed [DISC_W-1:0] slot_sym_data_q[Slots];
  logic signed [DISC_W-1:0] slot_sym_lobe0_q[Slots];
  logic signed [DISC_W-1:0] slot_sym_data0_q[Slots];
  logic signed [DISC_W-1:0] slot_sym_data1_q[Slots];

  rb_comb_calc #(
      .SLOT_INDEX_W(SlotW)
  ) u_calc (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (split_valid),
      .in_slot       (split_slot),
      .in_ch         (calc_dump.ch),
      .in_gen        (calc_dump.gen),
      .in_split      (calc_dump.split),
      .in_envelope   (calc_envelope),
      .in_early      (early_op),
      .in_prompt     (prompt_op),
      .in_late       (late_op),
      .in_very_early (very_early_op),
      .in_very_late  (very_late_op),
      .in_coherent   (coherent_op),
      .in_quadrature (quadrature_op),
      .in_cn0_ctl    (slot_cn0_ctl_q[split_slot]),
      .in_data       (data_op),
      .in_data_lobe  (data_lobe_op),
      .in_cfg        (calc_dump.cfg),
      .clear         (disc.clear),
      .clear_ch      (disc.clear_ch),
      .sym_valid     (sym_valid),
      .sym_slot      (sym_slot),
      .sym_prompt    (sym_prompt),
      .sym_data      (sym_data),
      .sym_lobe0     (sym_lobe0),
      .sym_data0     (sym_data0),
      .sym_data1     (sym_data1),
      .out_valid     (calc_valid),
      .out_slot      (calc_slot),
      .out_seq       (calc_result.seq),
      .out_code_disc (calc_result.code_disc),
      .out_pll_disc  (calc_result.pll_disc),
      .out_fll_disc  (calc_result.fll_disc),
      .out_sc_disc   (calc_result.sc_disc),
      .out_sp_disc   (calc_result.sp_disc),
      .out_cn0       (calc_result.cn0),
      .out_phase_lock(calc_result.phase_lock),
      .out_code_lock (calc_result.code_lock),
      .out_prev_valid(calc_result.prev_valid)
  );

  always_ff @(posedge clk) begin
    if (calc_valid) slot_result_q[calc_slot] <= calc_result;
    if (sym_valid) begin
      slot_sym_prompt_q[sym_slot] <= sym_prompt;
      slot_sym_data_q[sym_slot]   <= sym_data;
      slot_sym_lobe0_q[sym_slot]  <= sym_lobe0;
      slot_sym_data0_q[sym_slot]  <= sym_data0;
      slot_sym_data1_q[sym_slot]  <= sym_data1;
    end
  end

  // head slot out
  logic [SlotW-1:0] head;
  logic head_ready;
  logic [BeatIndexW-1:0] beat_q;
  logic record_sent_q;
  logic disc_sent_q;
  logic record_done;
  logic disc_done;
  logic release_slot;
  // verilator lint_off UNUSEDSIGNAL
  // the lane's code phase and secondary indices are not recorded
  dump_t head_dump;
  // verilator lint_on UNUSEDSIGNAL
  result_t head_result;
  rec_header_t header;
  disc_beat_t disc_beat;
  logic [BEAT_W-1:0] beat_data;

  assign head = read_ptr_q[SlotW-1:0];
  assign head_ready = slot_done_q[head] && (write_ptr_q != read_ptr_q) && rst_n;
  assign head_dump = slot_dump_q[head];
  assign head_result = slot_result_q[head];

  always_comb begin
    header = '0;
    header.rec_type = REC_DUMP;
    header.ch = head_dump.ch;
    header.gen = head_dump.gen;
    header.length_beats = $bits(header.length_beats)'(DUMP_BEATS);
    header.seq = head_result.seq;
    header.flags = {
      (FlagsW - 4)'(0),
      head_dump.sync_applied,
      |head_dump.saturated,
      head_dump.overrun,
      head_dump.split
    };

    disc_beat = '{
        sc_offset: head_dump.ctl.sc_offset,
        reserved: '0,
        fields: '{
            prev_valid: head_result.prev_valid,
            mode: head_dump.ctl.mode,
            code_lock: head_result.code_lock,
            phase_lock: head_result.phase_lock,
            cn0: head_result.cn0,
            sc_disc: head_result.sc_disc,
            fll_disc: head_result.fll_disc,
            pll_disc: head_result.pll_disc,
            code_disc: head_result.code_disc
        }
    };

    unique case (beat_q)
      BeatIndexW'(0): beat_data = BEAT_W'({head_dump.chunk, head_dump.offset, header});
      BeatIndexW'(1): beat_data = disc_beat;
      BeatIndexW'(2): beat_data = {head_dump.sums[0][TAP_E], head_dump.sums[0][TAP_VE]};
      BeatIndexW'(3): beat_data = {head_dump.sums[0][TAP_L], head_dump.sums[0][TAP_P]};
      BeatIndexW'(4): beat_data = {head_dump.sums[0][TAP_DP], head_dump.sums[0][TAP_VL]};
      BeatIndexW'(5): beat_data = {head_dump.sums[1][TAP_E], head_dump.sums[1][TAP_VE]};
      BeatIndexW'(6): beat_data = {head_dump.sums[1][TAP_L], head_dump.sums[1][TAP_P]};
      default: beat_data = {head_dump.sums[1][TAP_DP], head_dump.sums[1][TAP_VL]};
    endcase
  end

  assign record.valid = head_ready && !record_sent_q;
  assign record.last  = beat_q == BeatIndexW'(DUMP_BEATS - 1);
  assign record.ring  = RING_DUMP;
  assign record.data  = beat_data;

  always_comb begin
    disc.valid = head_ready && !disc_sent_q;
    disc.disc = '0;
    disc.disc.ch = head_dump.ch;
    disc.disc.gen = head_dump.gen;
    disc.disc.chunk = head_dump.chunk;
    disc.disc.offset = head_dump.offset;
    disc.disc.split = head_dump.split;
    disc.disc.sync_applied = head_dump.sync_applied;
    disc.disc.sym = head_dump.sym;
    disc.disc.bit_win = head_dump.bit_win;
    disc.disc.sec_win = head_dump.sec_win;
    disc.disc.data_en = head_dump.data_en;
    // a lobe's data code without a secondary code is reported at code 0's index
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      disc.disc.data_idx[lobe] = head_dump.data_sec[lobe] ? head_dump.sec_idx[2*lobe+1] :
          head_dump.sec_idx[CODE_LOBE0_PILOT];
    end
    disc.disc.int_len = head_dump.int_len;
    disc.disc.sec_base = head_dump.sec_base;
    disc.disc.sec_len = head_dump.sec_len;
    disc.disc.sec_idx = head_dump.sec_idx[CODE_LOBE0_PILOT];
    disc.disc.null_disc = 1'b0;
    disc.disc.prev_valid = head_result.prev_valid;
    disc.disc.code_lock = head_result.code_lock;
    disc.disc.phase_lock = head_result.phase_lock;
    disc.disc.cn0 = head_result.cn0;
    disc.disc.sc_disc = head_result.sc_disc;
    disc.disc.sp_disc = head_result.sp_disc;
    disc.disc.sym_p = slot_sym_prompt_q[head];
    disc.disc.sym_dp = slot_sym_data_q[head];
    disc.disc.sym_p0 = slot_sym_lobe0_q[head];
    disc.disc.sym_dp0 = slot_sym_data0_q[head];
    disc.disc.sym_dp1 = slot_sym_data1_q[head];
    disc.disc.code_disc = head_result.code_disc;
    disc.disc.fll_disc = head_result.fll_disc;
    disc.disc.pll_disc = head_result.pll_disc;
    disc.disc.ctl = head_dump.ctl;
    disc.disc.cfg = head_dump.cfg;
  end

  assign record_done = record_sent_q || (record.valid && record.ready && record.last);
  assign disc_done = disc_sent_q || (disc.valid && disc.ready);
  assign release_slot = head_ready && record_done && disc_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      record_sent_q <= 1'b0;
      disc_sent_q <= 1'b0;
    end else begin
      if (record.valid && record.ready) beat_q <= record.last ? '0 : beat_q + 1'b1;
      if (release_slot) begin
        record_sent_q <= 1'b0;
        disc_sent_q   <= 1'b0;
      end else begin
        record_sent_q <= record_done;
        disc_sent_q   <= disc_done;
      end
    end
  end

  // slot pointers and completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      slot_done_q <= '0;
    end else begin
      if (take) write_ptr_q <= write_ptr_q + 1'b1;
      if (release_slot) read_ptr_q <= read_ptr_q + 1'b1;
      if (calc_valid) slot_done_q[calc_slot] <= 1'b1;
      if (release_slot) slot_done_q[head] <= 1'b0;
    end
  end

endmodule
