module rb_comb_calc
  import rb_pkg::*;
#(
    parameter int SLOT_INDEX_W = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic        [SLOT_INDEX_W-1:0] in_slot,
    input  logic        [        CH_W-1:0] in_ch,
    input  logic        [       GEN_W-1:0] in_gen,
    input  logic                           in_split,
    input  logic                           in_envelope,
    input  comb_op_t                       in_early      [N_LOBES],
    input  comb_op_t                       in_prompt     [N_LOBES],
    input  comb_op_t                       in_late       [N_LOBES],
    input  comb_op_t                       in_very_early [N_LOBES],
    input  comb_op_t                       in_very_late  [N_LOBES],
    input  comb_op_t                       in_coherent,
    input  comb_op_t                       in_quadrature,
    input  cn0_ctl_t                       in_cn0_ctl,
    // verilator lint_off UNUSEDSIGNAL
    // the configuration arrives whole and the loop fields are not needed here
    input  loop_cfg_t                      in_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic signed [   COMB_OP_W-1:0] in_data,
    input  logic signed [   COMB_OP_W-1:0] in_data_lobe  [N_LOBES],
    input  logic                           clear,
    input  logic        [        CH_W-1:0] clear_ch,
    output logic                           sym_valid,
    output logic        [SLOT_INDEX_W-1:0] sym_slot,
    output logic signed [      DISC_W-1:0] sym_prompt,
    output logic signed [      DISC_W-1:0] sym_data,
    output logic signed [      DISC_W-1:0] sym_lobe0,
    output logic signed [      DISC_W-1:0] sym_data0,
    output logic signed [      DISC_W-1:0] sym_data1,
    output logic                           out_valid,
    output logic        [SLOT_INDEX_W-1:0] out_slot,
    output logic        [       SEQ_W-1:0] out_seq,
    output logic signed [      DISC_W-1:0] out_code_disc,
    output logic signed [      DISC_W-1:0] out_pll_disc,
    output logic signed [      DISC_W-1:0] out_fll_disc,
    output logic signed [      DISC_W-1:0] out_sc_disc,
    output logic signed [      DISC_W-1:0] out_sp_disc,
    output logic        [       CN0_W-1:0] out_cn0,
    output logic                           out_phase_lock,
    output logic                           out_code_lock,
    output logic                           out_prev_valid
);

  // stage numbers
  localparam int StageQuotient = 24;
  localparam int StageCordicOut = 21;
  localparam int StageRead = COMB_STAGE_READ;
  localparam int StageState = StageRead + 2;
  localparam int StageWrite = COMB_STAGE_WRITE;
  localparam int StagePower = 7;
  localparam int Stages = StageWrite + 1;
  localparam int StateDepth = 128;
  localparam int StateWidth = 320;
  localparam int WarmDumps = 16;
  localparam int CountW = $clog2(WarmDumps) + 1;
  localparam int LobeOps = 4;
  localparam int SideOps = 8;
  localparam int SymShiftW = 6;
  localparam int SymShiftBase = 9;
  localparam int PowerShiftBase = 22;
  localparam int PowerExpW = 8;
  localparam int HalfPowerW = CN0_POWER_W / 2;
  localparam int LockDiffW = DISC_W + 1;
  localparam int FilterShift = 4;
  localparam int AngleSumW = ANGLE_W + 1;

  typedef struct packed {
    logic [SLOT_INDEX_W-1:0]    slot;
    logic [CH_W-1:0]            ch;
    logic [GEN_W-1:0]           gen;
    logic                       split;
    logic                       envelope;
    logic                       dot;
    logic                       norm;
    logic                       four_quad;
    logic [MS_LOG2_W-1:0]       ms_log2;
    logic [CN0_THRESHOLD_W-1:0] cn0_threshold;
    logic [DISC_W-1:0]          pli_threshold;
    cn0_ctl_t                   cn0_ctl;
  } ctx_t;

  typedef struct packed {
    logic               envelope;
    logic [ANGLE_W-1:0] angle_b;
    logic [CountW-1:0]  count;
    logic [DISC_W-1:0]  lock_filter;
    cn0_block_t         cn0;
    logic [ANGLE_W-1:0] angle;
    logic [SEQ_W-1:0]   seq;
    logic [GEN_W-1:0]   gen;
  } state_t;

  logic [Stages-1:0] valid_q;
  ctx_t ctx_q[Stages];

  // delayed operands
  logic [CountW-1:0] count_d_q[24:StageWrite];
  logic restart_d_q[24:StageWrite];
  logic signed [DISC_W-1:0] lock_filter_d_q[27:StageWrite];
  logic phase_above_d_q[28:StageWrite];
  logic signed [ANGLE_W-1:0] pll_d_q[24:StageWrite];
  logic signed [ANGLE_W-1:0] fll_d_q[24:StageWrite];
  logic signed [ANGLE_W-1:0] angle_d_q[23:StageWrite];
  logic signed [ANGLE_W-1:0] angle_b_d_q[23:StageWrite];
  logic prev_valid_d_q[24:StageWrite];
  logic [SEQ_W-1:0] seq_d_q[24:StageWrite];
  logic signed [DISC_W-1:0] code_d_q[25:StageWrite];
  logic signed [DISC_W-1:0] sc_d_q[25:StageWrite];
  logic signed [DISC_W-1:0] sp_d_q[25:StageWrite];

  // bit index of a scaled operand's top magnitude bit, signed for the compare with -1
  localparam int ScaledTop = int'(COMB_SCALED_W) - 2;

  // highest set bit
  function automatic int highest_bit(input logic [COMB_OP_W-1:0] value);
    int position = -1;
    for (int index = 0; index < COMB_OP_W; index++) begin
      if (value[index]) position = index;
    end
    return position;
  endfunction

  function automatic logic [COMB_OP_W-1:0] ones_magnitude(input logic signed [COMB_OP_W-1:0] value);
    return value ^ {COMB_OP_W{value[COMB_OP_W-1]}};
  endfunction

  function automatic logic [COMB_SHIFT_W-1:0] block_shift(input logic [COMB_OP_W-1:0] mask);
    int top;
    top = highest_bit(mask);
    return top > ScaledTop ? COMB_SHIFT_W'(top - ScaledTop) : '0;
  endfunction

  localparam logic signed [COMB_OP_W-1:0] ScaledMax = (COMB_OP_W'(1) <<< (COMB_SCALED_W - 1)) - 1;

  function automatic logic signed [COMB_SCALED_W-1:0] sat16(
      input logic signed [COMB_OP_W-1:0] value);
    if (value > ScaledMax) return ScaledMax[COMB_SCALED_W-1:0];
    if (value < ~ScaledMax) return ~ScaledMax[COMB_SCALED_W-1:0];
    return value[COMB_SCALED_W-1:0];
  endfunction

  // stage valid and context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    ctx_q[0] <= '{
        slot: in_slot,
        ch: in_ch,
        gen: in_gen,
        split: in_split,
        envelope: in_envelope,
        dot: in_cfg.dll_type == DLL_DOT,
        norm: in_cfg.dll_norm,
        four_quad: in_cfg.pll_type == PLL_FOUR_QUAD,
        ms_log2: in_cfg.dump_ms_log2,
        cn0_threshold: in_cfg.cn0_threshold,
        pli_threshold: in_cfg.pli_threshold,
        cn0_ctl: in_cn0_ctl
    };
    for (int stage = 1; stage < Stages; stage++) ctx_q[stage] <= ctx_q[stage-1];
  end

  // stage 0: operands
  comb_op_t early_q[N_LOBES];
  comb_op_t late_q[N_LOBES];
  comb_op_t lobe_prompt_q[N_LOBES];
  comb_op_t very_early_q[N_LOBES];
  comb_op_t very_late_q[N_LOBES];
  comb_op_t prompt_q;
  comb_op_t quadrature_q;
  logic signed [COMB_OP_W-1:0] data_q;
  logic signed [COMB_OP_W-1:0] data_lobe_q[N_LOBES];

  always_ff @(posedge clk) begin
    early_q       <= in_early;
    late_q        <= in_late;
    lobe_prompt_q <= in_prompt;
    very_early_q  <= in_very_early;
    very_late_q   <= in_very_late;
    prompt_q      <= in_coherent;
    quadrature_q  <= in_quadrature;
    data_q        <= in_data;
    data_lobe_q   <= in_data_lobe;
  end

  // stage 1: early-minus-late differences, symbol values
  // the differences are formed whatever the discriminator type and selected a stage later, because
  // a select folded into the subtract becomes its carry-in and synthesis may then build a ripple
  logic signed [COMB_OP_W-1:0] diff_q       [N_LOBES] [2];
  logic signed [COMB_OP_W-1:0] early_op_q   [N_LOBES] [2];
  logic signed [COMB_OP_W-1:0] late_op_q    [N_LOBES] [2];
  logic signed [COMB_OP_W-1:0] lobe_op_q    [N_LOBES] [2];
  logic signed [COMB_OP_W-1:0] side_op_q    [SideOps];
  logic signed [COMB_OP_W-1:0] prompt_op_q  [      2];
  logic signed [COMB_OP_W-1:0] quad_op_q    [      2];
  logic signed [   DISC_W-1:0] sym_prompt_q;
  logic signed [   DISC_W-1:0] sym_data_q;
  logic signed [   DISC_W-1:0] sym_lobe0_q;
  logic signed [   DISC_W-1:0] sym_data0_q;
  logic signed [   DISC_W-1:0] sym_data1_q;
  logic        [SymShiftW-1:0] sym_shift;

  assign sym_shift = SymShiftW'(SymShiftBase) + SymShiftW'(ctx_q[0].ms_log2);

  always_ff @(posedge clk) begin
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      diff_q[lobe][0]     <= early_q[lobe].i - late_q[lobe].i;
      diff_q[lobe][1]     <= early_q[lobe].q - late_q[lobe].q;
      early_op_q[lobe][0] <= early_q[lobe].i;
      early_op_q[lobe][1] <= early_q[lobe].q;
      late_op_q[lobe][0]  <= late_q[lobe].i;
      late_op_q[lobe][1]  <= late_q[lobe].q;
      lobe_op_q[lobe][0]  <= lobe_prompt_q[lobe].i;
      lobe_op_q[lobe][1]  <= lobe_prompt_q[lobe].q;
      side_op_q[2*lobe]   <= very_early_q[lobe].i;
      side_op_q[2*lobe+1] <= very_early_q[lobe].q;
      side_op_q[2*lobe+4] <= very_late_q[lobe].i;
      side_op_q[2*lobe+5] <= very_late_q[lobe].q;
    end
    prompt_op_q[0] <= prompt_q.i;
    prompt_op_q[1] <= prompt_q.q;
    quad_op_q[0]   <= quadrature_q.i;
    quad_op_q[1]   <= quadrature_q.q;
    sym_prompt_q   <= sat16(prompt_q.i >>> sym_shift);
    sym_data_q     <= sat16(data_q >>> sym_shift);
    if (ctx_q[0].split) begin
      sym_lobe0_q <= sat16(lobe_prompt_q[1].i >>> (sym_shift + 1'b1));
      sym_data0_q <= sat16(data_lobe_q[0] >>> (sym_shift + 1'b1));
      sym_data1_q <= sat16(data_lobe_q[1] >>> (sym_shift + 1'b1));
    end else begin
      sym_lobe0_q <= sat16(prompt_q.i >>> sym_shift);
      sym_data0_q <= sat16(data_q >>> sym_shift);
      sym_data1_q <= '0;
    end
  end

  assign sym_valid  = valid_q[1];
  assign sym_slot   = ctx_q[1].slot;
  assign sym_prompt = sym_prompt_q;
  assign sym_data   = sym_data_q;
  assign sym_lobe0  = sym_lobe0_q;
  assign sym_data0  = sym_data0_q;
  assign sym_data1  = sym_data1_q;

  // code, subcarrier and side-peak groups
  logic signed [DISC_W-1:0] code_quotient;
  logic signed [DISC_W-1:0] code_raw;
  logic signed [DISC_W-1:0] sub_quotient;
  logic signed [DISC_W-1:0] side_quotient;

  rb_comb_ratio u_ratio (
      .clk          (clk),
      .dot          (ctx_q[1].dot),
      .norm         (ctx_q[1].norm),
      .ms_log2      (ctx_q[1].ms_log2),
      .diff         (diff_q),
      .early        (early_op_q),
      .late         (late_op_q),
      .lobe_prompt  (lobe_op_q),
      .prompt       (prompt_op_q),
      .quadrature   (quad_op_q),
      .side         (side_op_q),
      .code_quotient(code_quotient),
      .code_raw     (code_raw),
      .sub_quotient (sub_quotient),
      .side_quotient(side_quotient)
  );

  // stage 2: prompt groups
  logic signed [COMB_OP_W-1:0] prompt_op2_q[2];
  logic signed [COMB_OP_W-1:0] lobe_op2_q[LobeOps];
  logic [COMB_SHIFT_W-1:0] prompt_shift_q;
  logic [COMB_SHIFT_W-1:0] lobe_shift_q;
  logic [COMB_OP_W-1:0] prompt_mask;
  logic [COMB_OP_W-1:0] lobe_mask;

  always_comb begin
    prompt_mask = ones_magnitude(prompt_op_q[0]) | ones_magnitude(prompt_op_q[1]);
    lobe_mask   = '0;
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      lobe_mask |= ones_magnitude(lobe_op_q[lobe][0]) | ones_magnitude(lobe_op_q[lobe][1]);
    end
  end

  always_ff @(posedge clk) begin
    prompt_op2_q <= prompt_op_q;
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      lobe_op2_q[2*lobe]   <= lobe_op_q[lobe][0];
      lobe_op2_q[2*lobe+1] <= lobe_op_q[lobe][1];
    end
    prompt_shift_q <= block_shift(prompt_mask);
    lobe_shift_q   <= block_shift(lobe_mask);
  end

  // stage 3: scaled operands
  logic signed [COMB_SCALED_W-1:0] prompt_s_q[2];
  logic signed [COMB_SCALED_W-1:0] lobe_s_q[LobeOps];
  logic [COMB_SHIFT_W-1:0] lobe_shift3_q;

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      prompt_s_q[index] <= sat16(prompt_op2_q[index] >>> prompt_shift_q);
    end
    for (int index = 0; index < LobeOps; index++) begin
      lobe_s_q[index] <= sat16(lobe_op2_q[index] >>> lobe_shift_q);
    end
    lobe_shift3_q <= lobe_shift_q;
  end

  // stage 4: products
  logic signed [COMB_PRODUCT_W-1:0] prompt_product_q[2];
  logic signed [COMB_PRODUCT_W-1:0] lobe_product_q[LobeOps];
  logic [COMB_SHIFT_W-1:0] lobe_shift4_q;

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      prompt_product_q[index] <= COMB_PRODUCT_W'(prompt_s_q[index]) *
          COMB_PRODUCT_W'(prompt_s_q[index]);
    end
    for (int index = 0; index < LobeOps; index++) begin
      lobe_product_q[index] <= COMB_PRODUCT_W'(lobe_s_q[index]) * COMB_PRODUCT_W'(lobe_s_q[index]);
    end
    lobe_shift4_q <= lobe_shift3_q;
  end

  // stage 5: pair sums
  logic signed [COMB_PAIR_W-1:0] pli_num5_q, pli_den5_q;
  logic signed [COMB_PAIR_W-1:0] lobe_num5_q[N_LOBES];
  logic signed [COMB_PAIR_W-1:0] lobe_den5_q[N_LOBES];
  logic [COMB_SHIFT_W-1:0] lobe_shift5_q;

  always_ff @(posedge clk) begin
    pli_num5_q <= COMB_PAIR_W'(prompt_product_q[0]) - COMB_PAIR_W'(prompt_product_q[1]);
    pli_den5_q <= COMB_PAIR_W'(prompt_product_q[0]) + COMB_PAIR_W'(prompt_product_q[1]);
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      lobe_num5_q[lobe] <= COMB_PAIR_W'(lobe_product_q[2*lobe]) -
          COMB_PAIR_W'(lobe_product_q[2*lobe+1]);
      lobe_den5_q[lobe] <= COMB_PAIR_W'(lobe_product_q[2*lobe]) +
          COMB_PAIR_W'(lobe_product_q[2*lobe+1]);
    end
    lobe_shift5_q <= lobe_shift4_q;
  end

  // stage 6: phase lock terms
  logic signed [COMB_NUM_W-1:0] pli_num_q;
  logic [COMB_PAIR_W-1:0] pli_den_q;
  logic [COMB_PAIR_W-1:0] power_raw_q;
  logic signed [PowerExpW-1:0] power_exp_q;

  always_ff @(posedge clk) begin
    if (ctx_q[5].envelope) begin
      pli_num_q <= COMB_NUM_W'(lobe_num5_q[0]) + COMB_NUM_W'(lobe_num5_q[1]);
      pli_den_q <= COMB_PAIR_W'(lobe_den5_q[0] + lobe_den5_q[1]);
    end else begin
      pli_num_q <= COMB_NUM_W'(pli_num5_q);
      pli_den_q <= pli_den5_q;
    end
    power_raw_q <= COMB_PAIR_W'(lobe_den5_q[0] + lobe_den5_q[1]);
    power_exp_q <= (PowerExpW'(lobe_shift5_q) <<< 1) - (PowerExpW'(ctx_q[5].ms_log2) <<< 1) -
        PowerExpW'(PowerShiftBase);
  end

  // stage 7: dump power
  localparam int PowerLeftMax = 2 * ((1 << COMB_SHIFT_W) - 1) - PowerShiftBase;
  localparam int PowerWideW = COMB_PAIR_W + PowerLeftMax;
  localparam logic [CN0_POWER_W-1:0] PowerMax = '1;

  logic [ PowerWideW-1:0] power_wide;
  logic [CN0_POWER_W-1:0] power_d_q  [StagePower:StageState];

  always_comb begin
    if (power_exp_q >= 0) power_wide = PowerWideW'(power_raw_q) << power_exp_q;
    else power_wide = PowerWideW'(power_raw_q) >> (-power_exp_q);
  end

  always_ff @(posedge clk) begin
    power_d_q[StagePower] <= power_wide > PowerWideW'(PowerMax) ? PowerMax :
        power_wide[CN0_POWER_W-1:0];
    for (int stage = StagePower + 1; stage <= StageState; stage++) begin
      power_d_q[stage] <= power_d_q[stage-1];
    end
  end

  // squared power, from halves in the two stages before the state read
  logic [2*HalfPowerW-1:0] square_part_q  [3];
  logic [CN0_SQUARE_W-1:0] power_square_q;
  logic [  HalfPowerW-1:0] power_low;
  logic [  HalfPowerW-1:0] power_high;

  assign power_low  = power_d_q[StageState-2][HalfPowerW-1:0];
  assign power_high = power_d_q[StageState-2][CN0_POWER_W-1:HalfPowerW];

  always_ff @(posedge clk) begin
    square_part_q[0] <= power_low * power_low;
    square_part_q[1] <= power_low * power_high;
    square_part_q[2] <= power_high * power_high;
    power_square_q <= CN0_SQUARE_W'(square_part_q[0]) +
        (CN0_SQUARE_W'(square_part_q[1]) << (HalfPowerW + 1)) +
        (CN0_SQUARE_W'(square_part_q[2]) << (2 * HalfPowerW));
  end

  // phase lock quotient
  logic signed [DISC_W-1:0] pli_quotient;

  rb_comb_div u_pli_div (
      .clk        (clk),
      .numerator  (pli_num_q),
      .denominator(pli_den_q),
      .quotient   (pli_quotient)
  );

  // prompt angle and lobe angles
  logic signed [ANGLE_W-1:0] angle;
  logic signed [ANGLE_W-1:0] lobe_angle[N_LOBES];

  rb_comb_cordic u_cordic (
      .clk  (clk),
      .x_in (prompt_s_q[0]),
      .y_in (prompt_s_q[1]),
      .angle(angle)
  );

  for (genvar lobe = 0; lobe < N_LOBES; lobe++) begin : g_lobe_cordic
    rb_comb_cordic u_cordic (
        .clk  (clk),
        .x_in (lobe_s_q[2*lobe]),
        .y_in (lobe_s_q[2*lobe+1]),
        .angle(lobe_angle[lobe])
    );
  end

  // per-channel state
  logic [MAX_CHANNELS-1:0] seen_q;
  logic ram_en;
  logic ram_we;
  logic [$clog2(StateDepth)-1:0] ram_addr;
  logic [StateWidth-1:0] ram_wdata;
  // verilator lint_off UNUSEDSIGNAL
  // spare bits of the state word
  logic [StateWidth-1:0] ram_rdata;
  // verilator lint_on UNUSEDSIGNAL
  state_t state_read;
  state_t state_write;

  rb_ram_sp #(
      .DEPTH(StateDepth),
      .WIDTH(StateWidth)
  ) u_state (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_comb begin
    ram_we = valid_q[StageWrite];
    ram_en = valid_q[StageWrite] || valid_q[StageRead];
    ram_addr = valid_q[StageWrite] ? ctx_q[StageWrite].ch : ctx_q[StageRead].ch;
    ram_wdata = StateWidth'(state_write);
  end

  assign state_read = state_t'(ram_rdata[$bits(state_t)-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      if (valid_q[StageWrite]) seen_q[ctx_q[StageWrite].ch] <= 1'b1;
      if (clear) seen_q[clear_ch] <= 1'b0;
    end
  end

  // stage 22: carrier discriminators
  // verilator lint_off UNUSEDSIGNAL
  // the generation is compared as the state is read
  state_t state_q;
  // verilator lint_on UNUSEDSIGNAL
  logic first_q;
  logic restart_q;
  logic no_prev;
  logic signed [ANGLE_W-1:0] angle_q;
  logic signed [ANGLE_W-1:0] lobe_angle_q[N_LOBES];
  logic signed [DISC_W-1:0] filter_prev_q[StageState+1:24];

  always_ff @(posedge clk) begin
    filter_prev_q[StageState+1] <= state_q.lock_filter;
    filter_prev_q[24] <= filter_prev_q[StageState+1];
  end

  always_ff @(posedge clk) begin
    state_q <= state_read;
    first_q <= !seen_q[ctx_q[StageCordicOut].ch] || state_read.gen != ctx_q[StageCordicOut].gen;
    angle_q <= angle;
    lobe_angle_q <= lobe_angle;
  end

  // a change between the envelope and the other forms only drops the previous angles
  assign restart_q = first_q || state_q.count == '0;
  assign no_prev   = restart_q || state_q.envelope != ctx_q[StageState].envelope;

  // stage 23
  logic signed [ANGLE_W-1:0] pll_q;
  logic signed [ANGLE_W-1:0] fll_q;
  logic prev_valid_q;
  logic [SEQ_W-1:0] seq_q;
  logic [CountW-1:0] count23_q;
  logic restart23_q;
  logic signed [ANGLE_W-1:0] angle_step;
  logic signed [ANGLE_W-1:0] lobe_step[N_LOBES];
  logic signed [ANGLE_W-1:0] lobe_fll_q[N_LOBES];

  localparam logic signed [ANGLE_W-1:0] QuarterCycle = ANGLE_W'(1) <<< (ANGLE_W - 2);
  localparam logic signed [ANGLE_W-1:0] HalfCycle = ANGLE_W'(1) <<< (ANGLE_W - 1);

  function automatic logic signed [ANGLE_W-1:0] fold(input logic signed [ANGLE_W-1:0] value);
    if (value >= QuarterCycle) return value - HalfCycle;
    if (value < -QuarterCycle) return value + HalfCycle;
    return value;
  endfunction

  always_comb begin
    angle_step   = angle_q - state_q.angle;
    lobe_step[0] = lobe_angle_q[0] - state_q.angle;
    lobe_step[1] = lobe_angle_q[1] - state_q.angle_b;
  end

  always_ff @(posedge clk) begin
    pll_q <= ctx_q[StageState].four_quad ? angle_q : fold(angle_q);
    prev_valid_q <= !no_prev;
    if (no_prev) fll_q <= '0;
    else fll_q <= ctx_q[StageState].four_quad ? angle_step : fold(angle_step);
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      lobe_fll_q[lobe] <= ctx_q[StageState].four_quad ? lobe_step[lobe] : fold(lobe_step[lobe]);
    end
    seq_q <= first_q ? '0 : state_q.seq;
    count23_q <= state_q.count;
    restart23_q <= restart_q;
  end

  // C/N0 estimate and code lock
  cn0_block_t cn0_block;
  logic [CN0_W-1:0] cn0;
  logic code_lock;

  rb_comb_cn0 u_cn0 (
      .clk         (clk),
      .restart     (restart_q),
      .power       (power_d_q[StageState]),
      .power_square(power_square_q),
      .block_prev  (state_q.cn0),
      .ctl         (ctx_q[StageState].cn0_ctl),
      .threshold   (ctx_q[StageState].cn0_threshold),
      .two_lobes   (ctx_q[StageState].split),
      .ms_log2     (ctx_q[StageState].ms_log2),
      .block       (cn0_block),
      .cn0         (cn0),
      .code_lock   (code_lock)
  );

  // stage 25: lock filter difference
  logic signed [LockDiffW-1:0] lock_diff_q;
  logic signed [DISC_W-1:0] lock_base_q;

  always_ff @(posedge clk) begin
    lock_base_q <= restart_d_q[24] ? pli_quotient : filter_prev_q[24];
    lock_diff_q <= restart_d_q[24] ? '0 : LockDiffW'(pli_quotient) - LockDiffW'(filter_prev_q[24]);
  end

  // stage 26: lock filter
  logic signed [DISC_W-1:0] lock_filter_q;

  always_ff @(posedge clk) begin
    lock_filter_q <= DISC_W'(LockDiffW'(lock_base_q) + (lock_diff_q >>> FilterShift));
  end

  // stage 27: phase lock compare
  logic phase_above_q;

  always_ff @(posedge clk) begin
    phase_above_q <= lock_filter_q > signed'(ctx_q[26].pli_threshold);
  end

  always_ff @(posedge clk) begin
    count_d_q[24] <= count23_q;
    restart_d_q[24] <= restart23_q;
    pll_d_q[24] <= pll_q;
    if (ctx_q[23].envelope && prev_valid_q) begin
      fll_d_q[24] <= ANGLE_W'((AngleSumW'(lobe_fll_q[0]) + AngleSumW'(lobe_fll_q[1])) >>> 1);
    end else begin
      fll_d_q[24] <= fll_q;
    end
    prev_valid_d_q[24] <= prev_valid_q;
    seq_d_q[24] <= seq_q;
    angle_d_q[23] <= ctx_q[StageState].envelope ? lobe_angle_q[0] : angle_q;
    angle_b_d_q[23] <= lobe_angle_q[1];
    for (int stage = 25; stage <= StageWrite; stage++) begin
      count_d_q[stage] <= count_d_q[stage-1];
      restart_d_q[stage] <= restart_d_q[stage-1];
      pll_d_q[stage] <= pll_d_q[stage-1];
      fll_d_q[stage] <= fll_d_q[stage-1];
      prev_valid_d_q[stage] <= prev_valid_d_q[stage-1];
      seq_d_q[stage] <= seq_d_q[stage-1];
    end
    for (int stage = 24; stage <= StageWrite; stage++) begin
      angle_d_q[stage]   <= angle_d_q[stage-1];
      angle_b_d_q[stage] <= angle_b_d_q[stage-1];
    end

    code_d_q[25] <= ctx_q[StageQuotient].norm ? code_quotient : code_raw;
    sc_d_q[25]   <= ctx_q[StageQuotient].split ? sub_quotient : '0;
    sp_d_q[25]   <= side_quotient;
    for (int stage = 26; stage <= StageWrite; stage++) begin
      code_d_q[stage] <= code_d_q[stage-1];
      sc_d_q[stage]   <= sc_d_q[stage-1];
      sp_d_q[stage]   <= sp_d_q[stage-1];
    end

    lock_filter_d_q[27] <= lock_filter_q;
    for (int stage = 28; stage <= StageWrite; stage++) begin
      lock_filter_d_q[stage] <= lock_filter_d_q[stage-1];
    end

    phase_above_d_q[28] <= phase_above_q;
    for (int stage = 29; stage <= StageWrite; stage++) begin
      phase_above_d_q[stage] <= phase_above_d_q[stage-1];
    end
  end

  // stage 34: state write
  logic [CountW-1:0] count_next;
  logic warm;

  always_comb begin
    count_next = restart_d_q[StageWrite] ? CountW'(1) :
        (count_d_q[StageWrite] >= CountW'(WarmDumps) ? CountW'(WarmDumps) :
        count_d_q[StageWrite] + 1'b1);
    warm = count_next >= CountW'(WarmDumps);

    state_write = '{
        envelope: ctx_q[StageWrite].envelope,
        angle_b: angle_b_d_q[StageWrite],
        count: count_next,
        lock_filter: lock_filter_d_q[StageWrite],
        cn0: cn0_block,
        angle: angle_d_q[StageWrite],
        seq: seq_d_q[StageWrite] + 1'b1,
        gen: ctx_q[StageWrite].gen
    };
  end

  always_comb begin
    out_valid = valid_q[StageWrite];
    out_slot = ctx_q[StageWrite].slot;
    out_seq = seq_d_q[StageWrite];
    out_code_disc = code_d_q[StageWrite];
    out_pll_disc = pll_d_q[StageWrite];
    out_fll_disc = fll_d_q[StageWrite];
    out_sc_disc = sc_d_q[StageWrite];
    out_sp_disc = sp_d_q[StageWrite];
    out_cn0 = cn0;
    out_phase_lock = warm && phase_above_d_q[StageWrite];
    out_code_lock = code_lock;
    out_prev_valid = prev_valid_d_q[StageWrite];
  end

endmodule
