module rb_loop_calc
  import rb_pkg::*;
(
    input  logic                           clk,
    input  loop_step_t                     step,
    // verilator lint_off UNUSEDSIGNAL
    // the set and the state arrive whole, and their generation, position and detector fields
    // serve the unit top
    input  disc_t                          job,
    input  loop_state_t                    state,
    // verilator lint_on UNUSEDSIGNAL
    input  logic signed  [ LOOP_ACC_W-1:0] w_avg,
    input  logic signed  [     RATE_W-1:0] aid_rate,
    input  logic                           aid_valid,
    input  logic                           monitor,
    input  loop_limits_t                   limits,
    output loop_state_t                    state_new,
    output logic signed  [ LOOP_ACC_W-1:0] w_avg_new,
    output logic signed  [     RATE_W-1:0] carr_rate,
    output logic         [     RATE_W-1:0] code_rate,
    output logic signed  [SC_OFFSET_W-1:0] sc_offset,
    output loop_mode_t                     mode,
    output logic                           lock_lost,
    output logic                           coast_timeout,
    output logic                           sp_event
);

  localparam int Wide = LOOP_ACC_W + 2;
  localparam int MulW = LOOP_GAIN_MANTISSA_W + LOOP_GAIN_SHIFT_W + 1;
  localparam int ProductW = 2 * MulW + 2;
  localparam int GainShiftW = LOOP_GAIN_SHIFT_W;
  localparam logic [GainShiftW-1:0] GainUnity = GainShiftW'(12);
  localparam int RateWideW = RATE_W + 2;
  localparam int HalfRateW = RATE_W / 2;
  localparam int CrossW = 2 * HalfRateW + 2;
  localparam int RateLsb = LOOP_ACC_W - RATE_W;
  localparam int FilterShift = 4;
  localparam int AverageShiftW = 3;
  localparam logic [AverageShiftW-1:0] AverageShift = AverageShiftW'(6);
  localparam int DiscWideW = DISC_W + 1;
  localparam int PeriodW = RATE_W + 2;
  // 2^15 at the scale of w, half a unit of the carrier rate
  localparam int CarrierHalfShift = 3;
  // 2^31 of the aiding product, added below its low 16 bits
  localparam logic signed [CrossW-1:0] AidHalf = CrossW'(1) <<< (HalfRateW - 1);
  localparam int Low = 25;
  localparam int High = Wide - Low;
  localparam logic signed [Wide-1:0] Max48 = (Wide'(1) <<< (LOOP_ACC_W - 1)) - 1;
  localparam logic signed [Wide-1:0] Min48 = -(Wide'(1) <<< (LOOP_ACC_W - 1));
  localparam logic signed [RATE_W-1:0] RateMax = (RATE_W'(1) <<< (RATE_W - 1)) - 1;
  localparam logic signed [RATE_W-1:0] RateMin = RATE_W'(1) <<< (RATE_W - 1);
  localparam logic signed [RateWideW-1:0] RateWideMax = RateWideW'(RateMax);
  localparam logic signed [RateWideW-1:0] RateWideMin = RateWideW'(RateMin);
  // 61 ppm above one chip per four samples
  localparam logic [RATE_W-1:0] MaxCodeRate = (RATE_W'(1) << 30) + (RATE_W'(1) << 16);
  localparam int OverflowW = Wide - LOOP_ACC_W + 1;
  localparam logic [LOOP_COUNT_W-1:0] MaxCount = '1;

  // sum halves
  function automatic logic [Low:0] low_sum(input logic [Low-1:0] left, input logic [Low-1:0] right);
    return {1'b0, left} + {1'b0, right};
  endfunction

  function automatic logic [High-1:0] high_sum(input logic [High-1:0] left,
                                               input logic [High-1:0] right, input logic carry);
    return left + right + High'(carry);
  endfunction

  // a sum is outside the state's range when its top bits differ
  function automatic logic overflow48(input logic [OverflowW-1:0] top);
    return top != '0 && top != '1;
  endfunction

  function automatic logic signed [Wide-1:0] sat48(input logic signed [Wide-1:0] value);
    if (!overflow48(value[Wide-1:Wide-3])) return value;
    return value[Wide-1] ? Min48 : Max48;
  endfunction

  function automatic logic signed [RATE_W-1:0] sat32_wide(input logic signed [Wide-1:0] value);
    if (value[Wide-1:RATE_W-1] == '0 || value[Wide-1:RATE_W-1] == '1) return value[RATE_W-1:0];
    return value[Wide-1] ? RateMin : RateMax;
  endfunction

  function automatic logic signed [RATE_W-1:0] sat32(input logic signed [RateWideW-1:0] value);
    if (value > RateWideMax) return RateMax;
    if (value < RateWideMin) return RateMin;
    return value[RATE_W-1:0];
  endfunction

  // gain product scaled by 2^(12 - shift), its rounding already added
  function automatic logic signed [Wide-1:0] scale(input logic signed [ProductW-1:0] product,
                                                   input logic [GainShiftW-1:0] shift);
    logic signed [Wide-1:0] wide;
    wide = Wide'(product);
    if (shift <= GainUnity) return wide <<< (GainUnity - shift);
    return wide >>> (shift - GainUnity);
  endfunction

  // half of the unit that the scaling drops, plus the carrier rate's own half unit when asked
  function automatic logic [ProductW-1:0] round_addend(input logic [GainShiftW-1:0] shift,
                                                       input logic carrier_half);
    logic [ProductW-1:0] addend;
    addend = '0;
    if (shift > GainUnity) addend[int'(shift)-int'(GainUnity)-1] = 1'b1;
    if (carrier_half) addend[int'(shift)+CarrierHalfShift] = 1'b1;
    return addend;
  endfunction

  function automatic logic signed [RATE_W-1:0] clamp_rate(input logic signed [Wide-1:0] value);
    if (!overflow48(value[Wide-1-:OverflowW])) return value[RateLsb+:RATE_W];
    return value[Wide-1] ? RateMin : RateMax;
  endfunction

  function automatic logic [LOOP_COUNT_W-1:0] count_up(input logic [LOOP_COUNT_W-1:0] value);
    return value == MaxCount ? value : value + 1'b1;
  endfunction

  // mode decision
  loop_mode_t                    track;
  loop_mode_t                    run_mode;
  logic                          lost_now;
  logic                          run_track_q;
  logic                          run_coast_q;
  logic                          run_fll_q;
  logic                          run_code_only_q;
  logic                          coast_entry_q;
  logic                          lost_q;
  logic       [LOOP_COUNT_W-1:0] count_in_q;

  assign track = job.split ? MODE_SUBCARRIER : MODE_PLL;

  always_comb begin
    run_mode = track;
    lost_now = 1'b0;
    if (!monitor) begin
      if (job.split && state.mode == MODE_CODE_ONLY) run_mode = MODE_CODE_ONLY;
    end else begin
      unique case (state.mode)
        MODE_CODE_ONLY: run_mode = MODE_CODE_ONLY;
        MODE_FLL: run_mode = job.code_lock ? MODE_FLL : MODE_COAST;
        MODE_COAST: run_mode = job.code_lock ? MODE_FLL : MODE_COAST;
        default: begin
          if (state.count >= limits.pll_grace) begin
            if (!job.code_lock) run_mode = MODE_COAST;
            else if (!job.phase_lock) run_mode = MODE_FLL;
          end
        end
      endcase
      lost_now = ((state.mode == MODE_PLL || state.mode == MODE_SUBCARRIER) && run_mode != track)
          || (state.mode == MODE_FLL && run_mode == MODE_COAST);
    end
  end

  // aiding monitor
  logic signed [RATE_W:0] aid_step_q;
  logic signed [RATE_W:0] aid_limit;
  logic signed [RATE_W:0] aid_limit_low;
  logic aid_switch_on;
  logic aid_switch_off;
  logic jump_now;
  logic jump_q;
  logic signed [Wide-1:0] shift_q;

  assign aid_switch_on = aid_valid && !state.aid_on;
  assign aid_switch_off = !aid_valid && state.aid_on;
  assign aid_limit = $signed({1'b0, limits.aid_limit});
  assign aid_limit_low = -aid_limit;
  assign jump_now = aid_valid && state.aid_on && (aid_step_q > aid_limit || aid_step_q < aid_limit_low);

  logic signed [RATE_W-1:0] aid_high_q;
  logic signed [RATE_W-1:0] aid_low_q;

  // code discriminator filter
  logic signed [DiscWideW-1:0] cf_delta_q;
  logic signed [DISC_W-1:0] cf_new_q;
  logic signed [DiscWideW-1:0] cf_magnitude;
  logic signed [DiscWideW-1:0] fll_magnitude;
  logic settle_ok_q;
  logic flock_ok_q;
  logic [LOOP_COUNT_W-1:0] count_next_q;

  assign cf_magnitude  = cf_new_q < 0 ? -DiscWideW'(cf_new_q) : DiscWideW'(cf_new_q);
  assign fll_magnitude = job.fll_disc < 0 ? -DiscWideW'(job.fll_disc) : DiscWideW'(job.fll_disc);

  // term enables
  logic pll_on_q;
  logic fll_on_q;

  always_ff @(posedge clk) begin
    unique case (step)
      loop_step_t'(2): begin
        run_track_q <= run_mode == track;
        run_coast_q <= run_mode == MODE_COAST;
        run_fll_q <= run_mode == MODE_FLL;
        run_code_only_q <= run_mode == MODE_CODE_ONLY;
        coast_entry_q <= run_mode == MODE_COAST && state.mode != MODE_COAST;
        lost_q <= lost_now;
        count_in_q <= run_mode == state.mode ? state.count : '0;
        aid_step_q <= (RATE_W + 1)'(aid_rate) - (RATE_W + 1)'(state.aid_prev);
        if (aid_switch_on) shift_q <= -(Wide'(aid_rate) <<< 16);
        else if (aid_switch_off) shift_q <= Wide'(state.aid_prev) <<< 16;
        else shift_q <= '0;
        cf_delta_q <= DiscWideW'(job.code_disc) - DiscWideW'(state.cf);
        flock_ok_q <= fll_magnitude <= $signed({1'b0, limits.flock_threshold});
      end
      loop_step_t'(3): begin
        jump_q   <= jump_now;
        pll_on_q <= run_track_q && !jump_now;
        fll_on_q <= !run_coast_q && !jump_now;
        if (state.cf_valid) cf_new_q <= state.cf + DISC_W'(cf_delta_q >>> FilterShift);
        else cf_new_q <= job.code_disc;
        count_next_q <= count_up(count_in_q);
        aid_high_q <= sat32(RateWideW'(aid_rate) + RateWideMax);
        aid_low_q <= sat32(RateWideW'(aid_rate) + RateWideMin);
      end
      loop_step_t'(4): begin
        settle_ok_q <= cf_magnitude < $signed({1'b0, limits.settle_threshold});
      end
      default: ;
    endcase
  end

  // shared multiplier
  logic signed [MulW-1:0] mul_a_q;
  logic signed [MulW-1:0] mul_b_q;
  logic [GainShiftW-1:0] mul_shift_q;
  logic [ProductW-1:0] mul_round_q;
  logic signed [ProductW-1:0] product_q;
  logic [GainShiftW-1:0] product_shift_q;
  logic signed [Wide-1:0] term_q;
  logic signed [MulW-1:0] operand_a;
  logic signed [MulW-1:0] operand_b;
  logic [GainShiftW-1:0] operand_shift;
  logic signed [RATE_W-1:0] rate_total_q;
  loop_gain_t dll_gain;

  assign dll_gain = job.split && !run_code_only_q ? job.cfg.dll_k2 : job.cfg.dll_k1;

  // gain step operands
  loop_gain_t gain;
  logic gain_step;

  always_comb begin
    gain = '0;
    gain_step = step >= loop_step_t'(1) && step <= loop_step_t'(7);
    operand_a = '0;
    operand_b = '0;
    unique case (step)
      loop_step_t'(1): begin
        gain = job.cfg.pll_k3;
        operand_b = MulW'(job.pll_disc);
      end
      loop_step_t'(2): begin
        gain = job.cfg.fll_k2;
        operand_b = MulW'(job.fll_disc);
      end
      loop_step_t'(3): begin
        gain = job.cfg.pll_k2;
        operand_b = MulW'(job.pll_disc);
      end
      loop_step_t'(4): begin
        gain = job.cfg.fll_k1;
        operand_b = MulW'(job.fll_disc);
      end
      loop_step_t'(5): begin
        gain = job.cfg.pll_k1;
        operand_b = MulW'(job.pll_disc);
      end
      loop_step_t'(6): begin
        gain = dll_gain;
        operand_b = MulW'(job.code_disc);
      end
      loop_step_t'(7): begin
        gain = job.cfg.sdll_k1;
        operand_b = MulW'(job.sc_disc);
      end
      loop_step_t'(11): begin
        operand_a = MulW'(rate_total_q[HalfRateW-1:0]);
        operand_b = MulW'(job.cfg.carrier_to_code[HalfRateW-1:0]);
      end
      loop_step_t'(12): begin
        operand_a = MulW'(rate_total_q[HalfRateW-1:0]);
        operand_b = MulW'(job.cfg.carrier_to_code[RATE_W-1:HalfRateW]);
      end
      loop_step_t'(13): begin
        operand_a = MulW'($signed(rate_total_q[RATE_W-1:HalfRateW]));
        operand_b = MulW'(job.cfg.carrier_to_code[HalfRateW-1:0]);
      end
      loop_step_t'(14): begin
        operand_a = MulW'($signed(rate_total_q[RATE_W-1:HalfRateW]));
        operand_b = MulW'(job.cfg.carrier_to_code[RATE_W-1:HalfRateW]);
      end
      default: ;
    endcase

    // the PLL mantissa alone is dropped when its term is off, so the shift still places the
    // carrier rate's half unit
    if (gain_step) operand_a = step == loop_step_t'(5) && !pll_on_q ? '0 : MulW'(gain.mantissa);
  end

  assign operand_shift = gain.shift;

  always_ff @(posedge clk) begin
    mul_a_q <= operand_a;
    mul_b_q <= operand_b;
    mul_shift_q <= operand_shift;
    mul_round_q <= step <= loop_step_t'(7) ? round_addend(
        operand_shift, step == loop_step_t'(5)
    ) : '0;
    product_q <= ProductW'(mul_a_q) * ProductW'(mul_b_q) + signed'(mul_round_q);
    product_shift_q <= mul_shift_q;
    term_q <= scale(product_q, product_shift_q);
  end

  // gain terms of open paths enter the sums as zero
  logic signed [Wide-1:0] pll_term;
  logic signed [Wide-1:0] fll_term;

  assign pll_term = pll_on_q ? term_q : '0;
  assign fll_term = fll_on_q ? term_q : '0;

  // loop filter sums
  // sums wider than 32 bits are split at bit Low. The low half and its carry are registered one
  // step ahead of the high half, which lets a chain of sums still advance one step per add.
  logic [Low-1:0] acc_low_q;
  logic acc_carry_q;
  logic [High-1:0] acc_high_q;
  logic signed [Wide-1:0] acc_new_q;
  logic [Low-1:0] vel_low_q;
  logic vel_carry_q;
  logic [High-1:0] vel_high_q;
  logic signed [LOOP_ACC_W-1:0] vel_new_q;
  logic [Low-1:0] base_vel_low_q;
  logic base_vel_carry_q;
  logic signed [Wide-1:0] base_vel_sum;
  logic signed [Wide-1:0] base_vel_q;
  logic [Low-1:0] base_avg_low_q;
  logic base_avg_carry_q;
  logic signed [Wide-1:0] base_avg_sum;
  logic signed [Wide-1:0] base_avg_q;
  logic signed [Wide-1:0] avg_state;
  logic signed [Wide-1:0] avg_inverse;
  logic [High-1:0] vel_high;
  logic [Low:0] avg_diff_low;
  logic [Low-1:0] avg_diff_low_q;
  logic avg_diff_carry_q;
  logic signed [Wide-1:0] avg_diff_q;
  logic signed [Wide-1:0] avg_step_q;
  logic [AverageShiftW-1:0] avg_shift_q;
  logic [AverageShiftW-1:0] track_shift;
  logic [Low-1:0] avg_new_low_q;
  logic avg_new_carry_q;
  logic signed [LOOP_ACC_W-1:0] avg_new_q;
  logic [High-1:0] hold_q;
  logic signed [Wide-1:0] pll_term_q;
  logic signed [Wide-1:0] dll_term_q;
  logic [High-1:0] vel_top;
  logic [High-1:0] vel_top_q;
  logic vel_over_q;
  logic [Low-1:0] rate_low_q;
  logic rate_carry_q;
  logic [Low-1:0] max_low_q;
  logic max_carry_q;
  logic signed [Wide-1:0] rate_sum;
  logic [Low-1:0] aided_low_q;
  logic aided_carry_q;
  logic [Low-1:0] aided_max_low_q;
  logic aided_max_carry_q;
  logic [Low-1:0] term_aid_low_q;
  logic term_aid_carry_q;
  logic [High-1:0] term_aid_hold_q;
  logic [High-1:0] term_aid_high_q;
  logic signed [Wide-1:0] aided_sum;
  logic signed [Wide-1:0] aid_wide;
  logic [Low-1:0] base_low_q;
  logic base_carry_q;
  logic [High-1:0] base_high_q;
  logic [Low-1:0] code_low_q;
  logic code_carry_q;
  logic signed [CrossW-1:0] cross_q;
  logic signed [CrossW-1:0] upper_q;
  logic signed [Wide-1:0] acc_state;
  logic signed [Wide-1:0] vel_state;
  logic signed [Wide-1:0] acc_feed;
  logic signed [Wide-1:0] nominal;
  logic signed [Wide-1:0] product_wide;
  logic signed [Wide-1:0] upper_shifted;
  logic signed [Wide-1:0] code_sum;

  // an aiding jump restarts both integrators from zero
  assign acc_state = jump_q ? '0 : Wide'(state.a);
  assign vel_state = Wide'(state.w);
  assign avg_state = Wide'(w_avg);
  assign acc_feed = run_coast_q ? '0 : acc_new_q;
  assign nominal = $signed(Wide'({1'b0, job.cfg.code_rate_nominal}));
  assign product_wide = Wide'(product_q);
  assign upper_shifted = Wide'(upper_q >>> 16);
  assign vel_top = high_sum(vel_high_q, acc_feed[Wide-1:Low], vel_carry_q);
  assign base_vel_sum = {
    high_sum(vel_state[Wide-1:Low], shift_q[Wide-1:Low], base_vel_carry_q), base_vel_low_q
  };
  assign base_avg_sum = {
    high_sum(avg_state[Wide-1:Low], shift_q[Wide-1:Low], base_avg_carry_q), base_avg_low_q
  };

  // average of w', its step a 2^-k part of w' less the average
  assign avg_inverse = ~base_avg_q;
  assign vel_high = High'($signed(vel_new_q[LOOP_ACC_W-1:Low]));
  assign avg_diff_low = {1'b0, vel_new_q[Low-1:0]} + {1'b0, avg_inverse[Low-1:0]} + (Low + 1)'(1);

  // a fresh track averages over its own dumps, at most the last 64 or so
  always_comb begin
    track_shift = AverageShift;
    for (int k = 5; k >= 0; k--) begin
      if (count_next_q < (LOOP_COUNT_W'(2) << k)) track_shift = AverageShiftW'(k);
    end
  end

  // the carrier sum is formed for each saturation outcome of w', which is settled a step too late
  always_comb begin
    if (!vel_over_q) begin
      rate_sum = {high_sum(vel_top_q, pll_term_q[Wide-1:Low], rate_carry_q), rate_low_q};
    end else if (!vel_top_q[High-1]) begin
      rate_sum = {high_sum(Max48[Wide-1:Low], pll_term_q[Wide-1:Low], max_carry_q), max_low_q};
    end else begin
      rate_sum = {high_sum(Min48[Wide-1:Low], pll_term_q[Wide-1:Low], 1'b0), pll_term_q[Low-1:0]};
    end
  end

  // the same sum with the aiding rate added at bit 16, exact while w' + P(pll_k1) needs no clamp
  always_comb begin
    if (!vel_over_q) begin
      aided_sum = {high_sum(vel_top_q, term_aid_high_q, aided_carry_q), aided_low_q};
    end else if (!vel_top_q[High-1]) begin
      aided_sum = {
        high_sum(Max48[Wide-1:Low], term_aid_high_q, aided_max_carry_q), aided_max_low_q
      };
    end else begin
      aided_sum = {high_sum(Min48[Wide-1:Low], term_aid_high_q, 1'b0), term_aid_low_q};
    end
  end

  assign aid_wide = Wide'(aid_rate) <<< 16;

  assign code_sum = {high_sum(base_high_q, upper_shifted[Wide-1:Low], code_carry_q), code_low_q};

  always_ff @(posedge clk) begin
    unique case (step)
      loop_step_t'(3): begin
        {base_vel_carry_q, base_vel_low_q} <= low_sum(vel_state[Low-1:0], shift_q[Low-1:0]);
        {base_avg_carry_q, base_avg_low_q} <= low_sum(avg_state[Low-1:0], shift_q[Low-1:0]);
      end
      loop_step_t'(4): begin
        {acc_carry_q, acc_low_q} <= low_sum(acc_state[Low-1:0], pll_term[Low-1:0]);
        hold_q <= pll_term[Wide-1:Low];
        base_avg_q <= jump_q ? '0 : sat48(base_avg_sum);
        if (jump_q) base_vel_q <= '0;
        else if (coast_entry_q) base_vel_q <= sat48(base_avg_sum);
        else base_vel_q <= sat48(base_vel_sum);
      end
      loop_step_t'(5): begin
        acc_high_q <= high_sum(acc_state[Wide-1:Low], hold_q, acc_carry_q);
        {acc_carry_q, acc_low_q} <= low_sum(acc_low_q, fll_term[Low-1:0]);
        hold_q <= fll_term[Wide-1:Low];
      end
      loop_step_t'(6): begin
        acc_new_q <= sat48({high_sum(acc_high_q, hold_q, acc_carry_q), acc_low_q});
        {vel_carry_q, vel_low_q} <= low_sum(base_vel_q[Low-1:0], pll_term[Low-1:0]);
        hold_q <= pll_term[Wide-1:Low];
      end
      loop_step_t'(7): begin
        vel_high_q <= high_sum(base_vel_q[Wide-1:Low], hold_q, vel_carry_q);
        {vel_carry_q, vel_low_q} <= low_sum(vel_low_q, fll_term[Low-1:0]);
        hold_q <= fll_term[Wide-1:Low];
      end
      loop_step_t'(8): begin
        vel_high_q <= high_sum(vel_high_q, hold_q, vel_carry_q);
        {vel_carry_q, vel_low_q} <= low_sum(vel_low_q, acc_feed[Low-1:0]);
        pll_term_q <= term_q;
        {term_aid_carry_q, term_aid_low_q} <= low_sum(term_q[Low-1:0], aid_wide[Low-1:0]);
        term_aid_hold_q <= term_q[Wide-1:Low];
      end
      loop_step_t'(9): begin
        vel_new_q <= LOOP_ACC_W'(sat48({vel_top, vel_low_q}));
        vel_top_q <= vel_top;
        vel_over_q <= overflow48(vel_top[High-1:High-3]);
        {rate_carry_q, rate_low_q} <= low_sum(vel_low_q, pll_term_q[Low-1:0]);
        {max_carry_q, max_low_q} <= low_sum(Max48[Low-1:0], pll_term_q[Low-1:0]);
        term_aid_high_q <= high_sum(term_aid_hold_q, aid_wide[Wide-1:Low], term_aid_carry_q);
        {aided_carry_q, aided_low_q} <= low_sum(vel_low_q, term_aid_low_q);
        {aided_max_carry_q, aided_max_low_q} <= low_sum(Max48[Low-1:0], term_aid_low_q);
        dll_term_q <= run_coast_q ? '0 : term_q;
      end
      loop_step_t'(10): begin
        if (!aid_valid) rate_total_q <= clamp_rate(rate_sum);
        else if (!overflow48(rate_sum[Wide-1:Wide-3])) rate_total_q <= clamp_rate(aided_sum);
        else if (rate_sum[Wide-1]) rate_total_q <= aid_low_q;
        else rate_total_q <= aid_high_q;
        {base_carry_q, base_low_q} <= low_sum(nominal[Low-1:0], dll_term_q[Low-1:0]);
      end
      loop_step_t'(11): begin
        base_high_q <= high_sum(nominal[Wide-1:Low], dll_term_q[Wide-1:Low], base_carry_q);
      end
      loop_step_t'(13): upper_q <= CrossW'(product_q[RATE_W-1:HalfRateW]) + AidHalf;
      loop_step_t'(14): cross_q <= CrossW'(product_q);
      loop_step_t'(15): cross_q <= cross_q + CrossW'(product_q);
      loop_step_t'(16): begin
        upper_q <= upper_q + cross_q;
        {base_carry_q, base_low_q} <= low_sum(base_low_q, product_wide[Low-1:0]);
        hold_q <= product_wide[Wide-1:Low];
      end
      loop_step_t'(17): begin
        base_high_q <= high_sum(base_high_q, hold_q, base_carry_q);
        {code_carry_q, code_low_q} <= low_sum(base_low_q, upper_shifted[Low-1:0]);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    unique case (step)
      loop_step_t'(4): begin
        if (run_code_only_q) avg_shift_q <= '0;
        else if (run_track_q) avg_shift_q <= track_shift;
        else avg_shift_q <= AverageShift;
      end
      loop_step_t'(10): {avg_diff_carry_q, avg_diff_low_q} <= avg_diff_low;
      loop_step_t'(11): begin
        avg_diff_q <= {
          high_sum(vel_high, avg_inverse[Wide-1:Low], avg_diff_carry_q), avg_diff_low_q
        };
      end
      loop_step_t'(12): avg_step_q <= avg_diff_q >>> avg_shift_q;
      loop_step_t'(13): begin
        {avg_new_carry_q, avg_new_low_q} <= low_sum(base_avg_q[Low-1:0], avg_step_q[Low-1:0]);
      end
      loop_step_t'(14): begin
        avg_new_q <= LOOP_ACC_W'({
          high_sum(base_avg_q[Wide-1:Low], avg_step_q[Wide-1:Low], avg_new_carry_q), avg_new_low_q
        });
      end
      default: ;
    endcase
  end

  always_comb begin
    if (code_sum < 0) code_rate = '0;
    else if (code_sum > Wide'(MaxCodeRate)) code_rate = MaxCodeRate;
    else code_rate = code_sum[RATE_W-1:0];
  end

  assign carr_rate = rate_total_q;

  // subcarrier loop and side-peak check
  logic signed [SC_OFFSET_W-1:0] sc_state;
  logic [Low-1:0] sc_low_q;
  logic sc_carry_q;
  logic [High-1:0] sc_hold_q;
  logic signed [Wide-1:0] sc_sum_q;
  logic signed [SC_OFFSET_W-1:0] sc_first_q;
  logic signed [PeriodW-1:0] half_period;
  logic signed [PeriodW-1:0] quarter_period;
  logic sc_above_q;
  logic sc_below_q;
  logic signed [DISC_W-1:0] sp_bound;
  logic sp_below_bound;
  logic sp_above_bound;
  logic centred_q;
  logic sc_step_q;
  logic signed [SC_OFFSET_W-1:0] sc_stepped_q;
  logic signed [Wide-1:0] sc_wide;
  logic [SP_EVENTS_W-1:0] sp_events_up_q;
  logic [SP_STEPS_W-1:0] sp_steps_up_q;
  logic sp_return_q;
  logic sp_step_taken;

  assign sp_bound = $signed({1'b0, limits.sp_threshold});
  assign sp_below_bound = job.sp_disc <= sp_bound;
  assign sp_above_bound = job.sp_disc >= -sp_bound;
  assign sc_state = job.ctl.sc_offset;
  assign sc_wide = Wide'(sc_state);
  assign half_period = PeriodW'(job.cfg.sc_half_period) <<< 16;
  assign quarter_period = PeriodW'(job.cfg.sc_half_period) <<< 15;

  always_ff @(posedge clk) begin
    unique case (step)
      loop_step_t'(10): begin
        {sc_carry_q, sc_low_q} <= low_sum(sc_wide[Low-1:0], term_q[Low-1:0]);
        sc_hold_q <= term_q[Wide-1:Low];
      end
      loop_step_t'(11):
      sc_sum_q <= {high_sum(sc_wide[Wide-1:Low], sc_hold_q, sc_carry_q), sc_low_q};
      loop_step_t'(12): sc_first_q <= sat32_wide(sc_sum_q);
      loop_step_t'(13): begin
        sc_above_q <= PeriodW'(sc_first_q) > quarter_period;
        sc_below_q <= PeriodW'(sc_first_q) < -quarter_period;
        centred_q  <= limits.sp_threshold == '0 || (sp_below_bound && sp_above_bound);
      end
      loop_step_t'(14): begin
        sc_step_q <= job.cfg.sc_half_period != '0 && centred_q && (sc_above_q || sc_below_q);
        if (job.cfg.sc_half_period == '0 || !centred_q) sc_stepped_q <= sc_first_q;
        else if (sc_above_q) sc_stepped_q <= sat32(PeriodW'(sc_first_q) - half_period);
        else if (sc_below_q) sc_stepped_q <= sat32(PeriodW'(sc_first_q) + half_period);
        else sc_stepped_q <= sc_first_q;
      end
      loop_step_t'(15): begin
        sp_events_up_q <= &state.sp_events ? state.sp_events : state.sp_events + 1'b1;
        sp_steps_up_q  <= &state.sp_steps ? state.sp_steps : state.sp_steps + 1'b1;
      end
      loop_step_t'(16): begin
        sp_return_q <= sp_step_taken && limits.sp_limit != '0 && sp_events_up_q == limits.sp_limit;
      end
      default: ;
    endcase
  end

  assign sp_step_taken = job.split && run_track_q && sc_step_q;

  // next mode and counters
  logic settle_q;
  logic flock_q;
  logic coast_out_q;
  loop_mode_t mode_q;
  logic [LOOP_COUNT_W-1:0] count_q;
  logic signed [DISC_W-1:0] cf_q;
  logic cf_valid_q;
  logic [SP_EVENTS_W-1:0] sp_events_q;
  logic [SP_STEPS_W-1:0] sp_steps_q;
  logic signed [SC_OFFSET_W-1:0] sc_out_q;

  always_ff @(posedge clk) begin
    if (step == loop_step_t'(5)) begin
      settle_q <= run_code_only_q && settle_ok_q && count_next_q >= limits.settle_dumps
          && (!monitor || job.code_lock);
      flock_q <= run_fll_q && flock_ok_q && count_next_q >= limits.flock_dumps;
      coast_out_q <= run_coast_q && limits.coast_timeout != '0
          && count_next_q >= limits.coast_timeout;
    end

    if (step == loop_step_t'(17)) begin
      cf_q <= state.cf;
      cf_valid_q <= state.cf_valid;
      if (run_code_only_q) begin
        if (settle_q) begin
          mode_q <= track;
          count_q <= '0;
          cf_valid_q <= 1'b0;
        end else begin
          mode_q <= MODE_CODE_ONLY;
          count_q <= settle_ok_q ? count_next_q : '0;
          cf_q <= cf_new_q;
          cf_valid_q <= 1'b1;
        end
      end else if (run_track_q) begin
        mode_q  <= sp_return_q ? MODE_CODE_ONLY : track;
        count_q <= sp_return_q ? '0 : count_next_q;
        if (sp_return_q) cf_valid_q <= 1'b0;
      end else if (run_fll_q) begin
        mode_q  <= flock_q ? track : MODE_FLL;
        count_q <= flock_q || !flock_ok_q ? '0 : count_next_q;
      end else begin
        mode_q  <= coast_out_q ? MODE_CODE_ONLY : MODE_COAST;
        count_q <= coast_out_q ? '0 : count_next_q;
        if (coast_out_q) cf_valid_q <= 1'b0;
      end

      if (settle_q) sp_events_q <= '0;
      else if (sp_step_taken) sp_events_q <= sp_events_up_q;
      else sp_events_q <= state.sp_events;
      sp_steps_q <= sp_step_taken ? sp_steps_up_q : state.sp_steps;

      if (job.split && settle_q) sc_out_q <= '0;
      else if (job.split && run_track_q) sc_out_q <= sc_stepped_q;
      else sc_out_q <= sc_state;
    end
  end

  // results, valid at step 18
  always_comb begin
    state_new = '0;
    state_new.a = acc_new_q[LOOP_ACC_W-1:0];
    state_new.w = vel_new_q;
    state_new.gen = job.gen;
    state_new.mode = mode_q;
    state_new.aid_on = aid_valid;
    state_new.aid_prev = aid_valid ? aid_rate : state.aid_prev;
    state_new.cf = cf_q;
    state_new.cf_valid = cf_valid_q;
    state_new.count = count_q;
    state_new.sp_events = sp_events_q;
    state_new.sp_steps = sp_steps_q;
  end

  assign w_avg_new = avg_new_q;

  assign mode = mode_q;
  assign sc_offset = sc_out_q;
  assign lock_lost = lost_q;
  assign coast_timeout = coast_out_q;
  assign sp_event = sp_step_taken;

endmodule
