module rb_lane_setup
  import rb_pkg::*;
  import rb_lane_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    // verilator lint_off UNUSEDSIGNAL
    // pass-through fields
    input  job_t        job,
    // verilator lint_on UNUSEDSIGNAL
    output logic        busy,
    output logic        done,
    output lane_setup_t result
);

  logic [SETUP_STEP_W-1:0] step;

  logic [      RATE_W-1:0] carr_rate;
  logic [      RATE_W-1:0] code_rate;
  logic [     PHASE_W-1:0] theta;
  logic [  CHIP_IDX_W-1:0] idx;
  logic [ CHIP_FRAC_W-1:0] frac;
  logic [  CHIP_IDX_W-1:0] code_len;
  logic [LOBE_RATIO_W-1:0] lobe_ratio;
  logic [     CHUNK_W-1:0] chunk;
  logic [     EPOCH_W-1:0] int_len;

  assign carr_rate  = job.ctl.carr_rate;
  assign code_rate  = job.ctl.code_rate;
  assign theta      = job.dyn.nco.carr_phase;
  assign idx        = job.dyn.nco.code_idx;
  assign frac       = job.dyn.nco.code_frac;
  assign code_len   = job.cfg.lane.code_len;
  assign lobe_ratio = job.cfg.lane.lobe_ratio;
  assign chunk      = job.chunk;
  assign int_len    = job.cfg.lane.int_len;

  // step sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start && !busy) begin
        busy <= 1'b1;
        step <= '0;
      end else if (busy) begin
        step <= step + 1'b1;
        if (step == SETUP_STEP_W'(SETUP_STEPS - 1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // shared 16x16 multiplier
  logic [MUL_W-1:0] mul_a;
  logic [MUL_W-1:0] mul_b;
  logic [MUL_W-1:0] mul_a_q;
  logic [MUL_W-1:0] mul_b_q;
  logic [PRODUCT_W-1:0] product;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    unique case (step)
      SETUP_STEP_W'(0): begin
        mul_a = lobe_ratio;
        mul_b = code_rate[MUL_W-1:0];
      end
      SETUP_STEP_W'(1): begin
        mul_a = lobe_ratio;
        mul_b = code_rate[PRODUCT_W-1:MUL_W];
      end
      SETUP_STEP_W'(2): begin
        mul_a = lobe_ratio;
        mul_b = frac[MUL_W-1:0];
      end
      SETUP_STEP_W'(3): begin
        mul_a = lobe_ratio;
        mul_b = frac[PRODUCT_W-1:MUL_W];
      end
      SETUP_STEP_W'(4): begin
        mul_a = lobe_ratio;
        mul_b = MUL_W'(idx);
      end
      SETUP_STEP_W'(5), SETUP_STEP_W'(10): begin
        mul_a = chunk[MUL_W-1:0];
        mul_b = (step == SETUP_STEP_W'(5)) ? job.if_rate_lo[MUL_W-1:0] : job.if_rate_hi[MUL_W-1:0];
      end
      SETUP_STEP_W'(6), SETUP_STEP_W'(11): begin
        mul_a = chunk[MUL_W-1:0];
        mul_b = (step == SETUP_STEP_W'(6)) ? job.if_rate_lo[PRODUCT_W-1:MUL_W] :
            job.if_rate_hi[PRODUCT_W-1:MUL_W];
      end
      SETUP_STEP_W'(7), SETUP_STEP_W'(12): begin
        mul_a = chunk[PRODUCT_W-1:MUL_W];
        mul_b = (step == SETUP_STEP_W'(7)) ? job.if_rate_lo[MUL_W-1:0] : job.if_rate_hi[MUL_W-1:0];
      end
      SETUP_STEP_W'(8), SETUP_STEP_W'(13): begin
        mul_a = chunk[MUL_W-1:0];
        mul_b = (step == SETUP_STEP_W'(8)) ? job.if_rate_lo[IF_RATE_W-1:PRODUCT_W] :
            job.if_rate_hi[IF_RATE_W-1:PRODUCT_W];
      end
      SETUP_STEP_W'(9), SETUP_STEP_W'(14): begin
        mul_a = chunk[PRODUCT_W-1:MUL_W];
        mul_b = (step == SETUP_STEP_W'(9)) ? job.if_rate_lo[PRODUCT_W-1:MUL_W] :
            job.if_rate_hi[PRODUCT_W-1:MUL_W];
      end
      default: begin
        mul_a = '0;
        mul_b = '0;
      end
    endcase
  end

  // the operands are registered so that the step decode stays off the multiply
  always_ff @(posedge clk) begin
    mul_a_q <= mul_a;
    mul_b_q <= mul_b;
    product <= mul_a_q * mul_b_q;
  end

  // fixed-point positions
  // an IF rate has IfFracW more fraction bits than a phase rate, and a chunk moves a phase by
  // CHUNK_SAMPLES times its rate
  localparam int unsigned HalfW = PHASE_W / 2;
  localparam int unsigned ChunkFracW = RATE_W - CHUNK_LOG2;
  localparam int unsigned IfFracW = IF_RATE_W - PHASE_W;
  localparam int unsigned LobeMidShift = MUL_W - LOBE_RATIO_FRAC;
  localparam int unsigned LobeHighShift = CHIP_FRAC_W - LOBE_RATIO_FRAC;
  localparam int unsigned OffsetLowShift = IfFracW - CHUNK_LOG2;
  localparam int unsigned OffsetMidShift = MUL_W - OffsetLowShift;
  localparam int unsigned OffsetHighShift = PRODUCT_W - OffsetLowShift;

  // guard bits of the signed wrap sums
  localparam int unsigned GuardW = 2;

  // product accumulation
  logic [PHASE_W-1:0] lobe_rate;
  logic [PHASE_W-1:0] lobe_phase;
  logic [PHASE_W-1:0] offset_lo;
  logic [PHASE_W-1:0] offset_hi;

  always_ff @(posedge clk) begin
    if (busy) begin
      unique case (step)
        SETUP_STEP_W'(2): lobe_rate <= product >> LOBE_RATIO_FRAC;
        SETUP_STEP_W'(3): lobe_rate <= lobe_rate + (product << LobeMidShift);
        SETUP_STEP_W'(4): lobe_phase <= product >> LOBE_RATIO_FRAC;
        SETUP_STEP_W'(5): lobe_phase <= lobe_phase + (product << LobeMidShift);
        SETUP_STEP_W'(6): lobe_phase <= lobe_phase + (product << LobeHighShift);
        SETUP_STEP_W'(7): offset_lo <= product >> OffsetLowShift;
        SETUP_STEP_W'(8), SETUP_STEP_W'(9): offset_lo <= offset_lo + (product << OffsetMidShift);
        SETUP_STEP_W'(10), SETUP_STEP_W'(11): offset_lo <= offset_lo + (product << OffsetHighShift);
        SETUP_STEP_W'(12): offset_hi <= product >> OffsetLowShift;
        SETUP_STEP_W'(13), SETUP_STEP_W'(14): offset_hi <= offset_hi + (product << OffsetMidShift);
        SETUP_STEP_W'(15), SETUP_STEP_W'(16): offset_hi <= offset_hi + (product << OffsetHighShift);
        default: ;
      endcase
    end
  end

  // per-pass wipeoff phase
  logic [PHASE_W-1:0] base_lo;
  logic [PHASE_W-1:0] base_hi;
  logic [PHASE_W-1:0] rate_lo;
  logic [PHASE_W-1:0] rate_hi;
  logic               rate_lo_carry;
  logic               rate_hi_carry;

  // the rate sums take two steps, because their operands come through the slot select
  always_ff @(posedge clk) begin
    if (busy) begin
      if (step == SETUP_STEP_W'(15)) begin
        {rate_lo_carry, rate_lo[HalfW-1:0]} <= {1'b0, carr_rate[HalfW-1:0]} +
            {1'b0, job.if_rate_lo[IfFracW+:HalfW]};
        {rate_hi_carry, rate_hi[HalfW-1:0]} <= {1'b0, carr_rate[HalfW-1:0]} +
            {1'b0, job.if_rate_hi[IfFracW+:HalfW]};
      end
      if (step == SETUP_STEP_W'(16)) begin
        rate_lo[PHASE_W-1:HalfW] <= carr_rate[RATE_W-1:HalfW] + job.if_rate_lo[IF_RATE_W-1-:HalfW] +
            HalfW'(rate_lo_carry);
        rate_hi[PHASE_W-1:HalfW] <= carr_rate[RATE_W-1:HalfW] + job.if_rate_hi[IF_RATE_W-1-:HalfW] +
            HalfW'(rate_hi_carry);
      end
      if (step == SETUP_STEP_W'(17)) begin
        base_lo <= theta + offset_lo;
        base_hi <= theta + offset_hi;
      end
      if (step == SETUP_STEP_W'(18)) begin
        result.phi0_lo     <= job.cfg.lane.split ? base_lo - lobe_phase : base_lo;
        result.phi0_hi     <= base_hi + lobe_phase;
        result.phi_rate_lo <= job.cfg.lane.split ? rate_lo - lobe_rate : rate_lo;
        result.phi_rate_hi <= rate_hi + lobe_rate;
      end
      if (step == SETUP_STEP_W'(19)) begin
        result.phi_rate3_lo <= {result.phi_rate_lo[PHASE_W-2:0], 1'b0} + result.phi_rate_lo;
        result.phi_rate3_hi <= {result.phi_rate_hi[PHASE_W-2:0], 1'b0} + result.phi_rate_hi;
      end
    end
  end

  // state after the chunk
  logic                                                      frac_carry;
  logic                                                      theta_carry;
  logic                                                      cycles_carry;
  logic        [         CHIP_IDX_W:0]                       idx_sum;
  logic signed [CHIP_IDX_W+GuardW-1:0]                       idx_less_len;
  logic signed [   EPOCH_W+GuardW-1:0]                       epoch_sum;
  // verilator lint_off UNUSEDSIGNAL
  // a sum below zero plus int_len is always in range
  logic signed [   EPOCH_W+GuardW-1:0]                       epoch_less;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [   EPOCH_W+GuardW-1:0]                       epoch_more;
  logic        [            EPOCH_W:0]                       epoch_next;
  logic        [          N_CODES-1:0][SEC_IDX_W+GuardW-1:0] sec_sum;
  logic        [          N_CODES-1:0][         SEC_IDX_W:0] sec_next;

  always_ff @(posedge clk) begin
    if (busy) begin
      unique case (step)
        SETUP_STEP_W'(0): begin
          result.rate3 <= {code_rate[RATE_W-2:0], 1'b0} + code_rate;
          {frac_carry, result.frac_end} <= {1'b0, frac} +
              {1'b0, code_rate[ChunkFracW-1:0], CHUNK_LOG2'(0)};
          {theta_carry, result.theta_end} <= {1'b0, theta} +
              {1'b0, carr_rate[ChunkFracW-1:0], CHUNK_LOG2'(0)};
          result.aligned <= job.ctl.sync_toggle != job.dyn.nco.sync_toggle;
          epoch_sum <= $signed(
              {GuardW'(0), job.dyn.nco.epoch}
          ) + $signed(
              {{GuardW{job.ctl.epoch_delta[EPOCH_W-1]}}, job.ctl.epoch_delta}
          );
          for (int j = 0; j < N_CODES; j++) begin
            sec_sum[j] <= {GuardW'(0), job.dyn.nco.sec_idx[j]} +
                        {job.ctl.sec_delta[j][SEC_LEN_W-1], job.ctl.sec_delta[j]};
          end
        end
        SETUP_STEP_W'(1): begin
          idx_sum <= {1'b0, idx} + (CHIP_IDX_W + 1)'(code_rate[RATE_W-1:ChunkFracW]) +
              {{CHIP_IDX_W{1'b0}}, frac_carry};
          {cycles_carry, result.cycles_end[HalfW-1:0]} <=
              {1'b0, job.dyn.nco.carr_cycles[HalfW-1:0]} +
              {1'b0, {(HalfW - CHUNK_LOG2) {carr_rate[RATE_W-1]}}, carr_rate[RATE_W-1:ChunkFracW]} +
              (HalfW + 1)'(theta_carry);
          epoch_less <= epoch_sum + $signed({GuardW'(0), int_len});
          epoch_more <= epoch_sum - $signed({GuardW'(0), int_len});
        end
        SETUP_STEP_W'(2): begin
          result.cycles_end[CYCLES_W-1:HalfW] <= job.dyn.nco.carr_cycles[CYCLES_W-1:HalfW] +
              {HalfW{carr_rate[RATE_W-1]}} + HalfW'(cycles_carry);
          idx_less_len <= $signed({1'b0, idx_sum}) - $signed({GuardW'(0), code_len});
          if (!result.aligned) begin
            result.epoch_end <= job.dyn.nco.epoch;
          end else if (epoch_sum < 0) begin
            result.epoch_end <= epoch_less[EPOCH_W-1:0];
          end else if (epoch_more >= 0) begin
            result.epoch_end <= epoch_more[EPOCH_W-1:0];
          end else begin
            result.epoch_end <= epoch_sum[EPOCH_W-1:0];
          end
        end
        SETUP_STEP_W'(3): begin
          result.wrap <= idx_less_len >= 0;
          result.idx_end <= (idx_less_len >= 0) ? idx_less_len[CHIP_IDX_W-1:0] :
                                                  idx_sum[CHIP_IDX_W-1:0];
          epoch_next <= {1'b0, result.epoch_end} + 1'b1;
        end
        SETUP_STEP_W'(4): begin
          result.boundary <= result.wrap && (epoch_next == {1'b0, int_len});
          if (result.wrap) begin
            result.epoch_end <= (epoch_next == {1'b0, int_len}) ? '0 : epoch_next[EPOCH_W-1:0];
          end
          result.chip_start <= window_start(idx, code_len);
          result.capture <= window_start(result.idx_end, code_len);
        end
        SETUP_STEP_W'(5): begin
          result.wrap_limit <= rel_limit(idx, code_len);
          result.early_limit <= (idx == '0) ? EARLY_LIMIT_W'(2) :
              (idx == CHIP_IDX_W'(1)) ? EARLY_LIMIT_W'(1) : EARLY_LIMIT_W'(0);
        end
        default: ;
      endcase
    end
  end

  // codes that follow code 0, one restoring remainder step a set-up step
  localparam int FollowW = SEC_IDX_W + 1;
  localparam int SecStartStep = 2;
  localparam int FollowLoad = SecStartStep + 1;
  localparam int FollowApply = FollowLoad + FollowW + 1;
  localparam int SecNextStep = FollowApply + 1;
  localparam int SecEndStep = SecNextStep + 1;

  logic [N_CODES-1:0][  FollowW-1:0] follow_dividend;
  logic [N_CODES-1:0][SEC_LEN_W-1:0] follow_rest;
  logic [N_CODES-1:0][  SEC_LEN_W:0] follow_partial;
  logic [N_CODES-1:0][  SEC_LEN_W:0] follow_trial;

  always_comb begin
    for (int j = 0; j < N_CODES; j++) begin
      follow_partial[j] = {follow_rest[j], follow_dividend[j][FollowW-1]};
      follow_trial[j]   = follow_partial[j] - {1'b0, job.cfg.lane.sec[j].len};
    end
  end

  always_ff @(posedge clk) begin
    if (busy) begin
      if (step == SETUP_STEP_W'(SecStartStep)) begin
        for (int j = 0; j < N_CODES; j++) begin
          result.sec_start[j] <= job.dyn.nco.sec_idx[j];
          if (result.aligned) begin
            result.sec_start[j] <= wrap_sec(sec_sum[j], job.cfg.lane.sec[j].len);
          end
        end
      end

      for (int j = 0; j < N_CODES; j++) begin
        if (step == SETUP_STEP_W'(FollowLoad)) begin
          follow_dividend[j] <= FollowW'(result.sec_start[CODE_LOBE0_PILOT]) +
              FollowW'(job.cfg.lane.sec[j].offset);
          follow_rest[j] <= '0;
        end else if (step > SETUP_STEP_W'(FollowLoad) && step < SETUP_STEP_W'(FollowApply)) begin
          follow_dividend[j] <= follow_dividend[j] << 1;
          follow_rest[j] <= follow_trial[j][SEC_LEN_W] ? follow_partial[j][SEC_LEN_W-1:0] :
              follow_trial[j][SEC_LEN_W-1:0];
        end
        if (step == SETUP_STEP_W'(FollowApply) && j != int'(CODE_LOBE0_PILOT) && result.aligned &&
            job.cfg.lane.sec[j].follow && job.cfg.lane.sec[j].len != '0) begin
          result.sec_start[j] <= SEC_IDX_W'(follow_rest[j]);
        end
      end

      // indices after the chunk
      if (step == SETUP_STEP_W'(SecNextStep)) begin
        result.sec_end <= result.sec_start;
        for (int j = 0; j < N_CODES; j++) begin
          sec_next[j] <= {1'b0, result.sec_start[j]} + 1'b1;
        end
      end
      if (step == SETUP_STEP_W'(SecEndStep) && result.wrap) begin
        for (int j = 0; j < N_CODES; j++) begin
          if (job.cfg.lane.sec[j].len == '0 || sec_next[j] == job.cfg.lane.sec[j].len) begin
            result.sec_end[j] <= '0;
          end else begin
            result.sec_end[j] <= sec_next[j][SEC_IDX_W-1:0];
          end
        end
      end
    end
  end

  // secondary index plus a signed delta, wrapped into [0, len)
  function automatic logic [SEC_IDX_W-1:0] wrap_sec(input logic [SEC_IDX_W+GuardW-1:0] sum,
                                                    input logic [SEC_LEN_W-1:0] len);
    logic signed [SEC_LEN_W+GuardW-1:0] value;
    logic signed [SEC_LEN_W+GuardW-1:0] modulus;
    value   = $signed({sum[SEC_IDX_W+GuardW-1], sum});
    modulus = $signed({GuardW'(0), len});
    if (len == '0) begin
      return '0;
    end else if (value < 0) begin
      return SEC_IDX_W'(value + modulus);
    end else if (value >= modulus) begin
      return SEC_IDX_W'(value - modulus);
    end
    return SEC_IDX_W'(value);
  endfunction

  // (index - 2) mod len
  function automatic logic [CHIP_IDX_W-1:0] window_start(input logic [CHIP_IDX_W-1:0] index,
                                                         input logic [CHIP_IDX_W-1:0] len);
    if (index >= CHIP_IDX_W'(WINDOW_BACK)) begin
      return index - CHIP_IDX_W'(WINDOW_BACK);
    end
    return index + len - CHIP_IDX_W'(WINDOW_BACK);
  endfunction

  // window chip at which the prompt enters the next epoch, saturated to the window index width
  function automatic logic [REL_W-1:0] rel_limit(input logic [CHIP_IDX_W-1:0] index,
                                                 input logic [CHIP_IDX_W-1:0] len);
    logic [CHIP_IDX_W:0] limit;
    limit = {1'b0, len} - {1'b0, index} + (CHIP_IDX_W + 1)'(WINDOW_BACK);
    if (limit > (CHIP_IDX_W + 1)'(REL_MAX)) begin
      return REL_W'(REL_MAX);
    end
    return limit[REL_W-1:0];
  endfunction

endmodule
