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
    // verilator lint_off UNUSEDSIGNAL
    // the configuration arrives whole and the loop fields are not needed here, nor the data
    // prompt's quadrature part
    input  loop_cfg_t                      in_cfg,
    input  comb_op_t                       in_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           clear,
    input  logic        [        CH_W-1:0] clear_ch,
    output logic                           sym_valid,
    output logic        [SLOT_INDEX_W-1:0] sym_slot,
    output logic signed [      DISC_W-1:0] sym_prompt,
    output logic signed [      DISC_W-1:0] sym_data,
    output logic                           out_valid,
    output logic        [SLOT_INDEX_W-1:0] out_slot,
    output logic        [       SEQ_W-1:0] out_seq,
    output logic signed [      DISC_W-1:0] out_code_disc,
    output logic signed [      DISC_W-1:0] out_pll_disc,
    output logic signed [      DISC_W-1:0] out_fll_disc,
    output logic signed [      DISC_W-1:0] out_sc_disc,
    output logic signed [      DISC_W-1:0] out_sp_disc,
    output logic        [            15:0] out_cn0,
    output logic                           out_phase_lock,
    output logic                           out_code_lock,
    output logic                           out_prev_valid
);

  // stage numbers
  localparam int StageCordicIn = 3;
  localparam int StageQuotient = 24;
  localparam int StageCordicOut = 21;
  localparam int StageRead = 20;
  localparam int StageWrite = 33;
  localparam int Stages = StageWrite + 1;
  localparam int StateDepth = 128;
  localparam int StateWidth = 128;
  localparam int WarmDumps = 16;
  localparam int LobeOps = 4;
  localparam int SideOps = 8;

  typedef struct packed {
    logic [SLOT_INDEX_W-1:0] slot;
    logic [CH_W-1:0]         ch;
    logic [GEN_W-1:0]        gen;
    logic                    split;
    logic                    envelope;
    logic                    dot;
    logic                    norm;
    logic                    four_quad;
    logic [3:0]              ms_log2;
    logic [7:0]              cn0_threshold;
    logic [15:0]             pli_threshold;
  } ctx_t;

  typedef struct packed {
    logic        envelope;
    logic [15:0] angle_b;
    logic [4:0]  count;
    logic [15:0] lock_filter;
    logic [31:0] variance;
    logic [23:0] mean;
    logic [15:0] angle;
    logic [15:0] seq;
    logic [1:0]  gen;
  } state_t;

  logic [Stages-1:0] valid_q;
  ctx_t ctx_q[Stages];

  // delayed operands of the later stages
  state_t state_d_q[24:StageWrite];
  logic restart_d_q[24:StageWrite];
  logic [23:0] mean_d_q[26:StageWrite];
  logic [31:0] variance_d_q[29:StageWrite];
  logic signed [15:0] lock_filter_d_q[27:StageWrite];
  logic phase_above_d_q[28:StageWrite];
  logic signed [ANGLE_W-1:0] pll_d_q[24:StageWrite];
  logic signed [ANGLE_W-1:0] fll_d_q[24:StageWrite];
  logic signed [ANGLE_W-1:0] angle_d_q[23:StageWrite];
  logic signed [ANGLE_W-1:0] angle_b_d_q[23:StageWrite];
  logic prev_valid_d_q[24:StageWrite];
  logic [15:0] seq_d_q[24:StageWrite];
  logic signed [DISC_W-1:0] code_d_q[25:StageWrite];
  logic signed [DISC_W-1:0] sc_d_q[25:StageWrite];
  logic signed [DISC_W-1:0] sp_d_q[25:StageWrite];
  logic [15:0] cn0_d_q[33:StageWrite];

  // index of the highest set bit, -1 for zero
  function automatic int highest_bit(input logic [33:0] value);
    int position = -1;
    for (int index = 0; index < 34; index++) begin
      if (value[index]) position = index;
    end
    return position;
  endfunction

  function automatic logic [33:0] ones_magnitude(input logic signed [33:0] value);
    return value ^ {34{value[33]}};
  endfunction

  function automatic logic [4:0] block_shift(input logic [33:0] mask);
    int top;
    top = highest_bit(mask);
    return top > 14 ? 5'(top - 14) : '0;
  endfunction

  function automatic logic signed [15:0] sat16(input logic signed [33:0] value);
    if (value > 34'sd32767) return 16'sd32767;
    if (value < -34'sd32768) return -16'sd32768;
    return value[15:0];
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
        pli_threshold: in_cfg.pli_threshold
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

  always_ff @(posedge clk) begin
    early_q       <= in_early;
    late_q        <= in_late;
    lobe_prompt_q <= in_prompt;
    very_early_q  <= in_very_early;
    very_late_q   <= in_very_late;
    prompt_q      <= in_coherent;
    quadrature_q  <= in_quadrature;
    data_q        <= in_data.i;
  end

  // stage 1: early-minus-late differences, symbol values
  // the differences are formed whatever the discriminator type and selected a stage later, because
  // a select folded into the subtract becomes its carry-in and synthesis may then build a ripple
  logic signed [      33:0] diff_q       [N_LOBES] [2];
  logic signed [      33:0] early_op_q   [N_LOBES] [2];
  logic signed [      33:0] late_op_q    [N_LOBES] [2];
  logic signed [      33:0] lobe_op_q    [N_LOBES] [2];
  logic signed [      33:0] side_op_q    [SideOps];
  logic signed [      33:0] prompt_op_q  [      2];
  logic signed [      33:0] quad_op_q    [      2];
  logic signed [DISC_W-1:0] sym_prompt_q;
  logic signed [DISC_W-1:0] sym_data_q;
  logic        [       5:0] sym_shift;

  assign sym_shift = 6'd9 + 6'(ctx_q[0].ms_log2);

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
  end

  assign sym_valid  = valid_q[1];
  assign sym_slot   = ctx_q[1].slot;
  assign sym_prompt = sym_prompt_q;
  assign sym_data   = sym_data_q;

  // code, subcarrier and side-peak discriminators, stages 2 to 24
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

  // stage 2: prompt groups and block shifts
  logic signed [33:0] prompt_op2_q[2];
  logic signed [33:0] lobe_op2_q[LobeOps];
  logic [4:0] prompt_shift_q;
  logic [4:0] lobe_shift_q;
  logic [33:0] prompt_mask;
  logic [33:0] lobe_mask;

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
  logic signed [15:0] prompt_s_q[2];
  logic signed [15:0] lobe_s_q[LobeOps];
  logic [4:0] prompt_shift3_q;
  logic [4:0] lobe_shift3_q;

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      prompt_s_q[index] <= sat16(prompt_op2_q[index] >>> prompt_shift_q);
    end
    for (int index = 0; index < LobeOps; index++) begin
      lobe_s_q[index] <= sat16(lobe_op2_q[index] >>> lobe_shift_q);
    end
    prompt_shift3_q <= prompt_shift_q;
    lobe_shift3_q   <= lobe_shift_q;
  end

  // stage 4: products
  logic signed [31:0] prompt_product_q[2];
  logic signed [31:0] lobe_product_q[LobeOps];

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      prompt_product_q[index] <= 32'(prompt_s_q[index]) * 32'(prompt_s_q[index]);
    end
    for (int index = 0; index < LobeOps; index++) begin
      lobe_product_q[index] <= 32'(lobe_s_q[index]) * 32'(lobe_s_q[index]);
    end
  end

  // stage 5: pair sums
  logic signed [33:0] pli_num5_q, pli_den5_q;
  logic signed [33:0] lobe_num5_q[N_LOBES];
  logic signed [33:0] lobe_den5_q[N_LOBES];

  always_ff @(posedge clk) begin
    pli_num5_q <= 34'(prompt_product_q[0]) - 34'(prompt_product_q[1]);
    pli_den5_q <= 34'(prompt_product_q[0]) + 34'(prompt_product_q[1]);
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      lobe_num5_q[lobe] <= 34'(lobe_product_q[2*lobe]) - 34'(lobe_product_q[2*lobe+1]);
      lobe_den5_q[lobe] <= 34'(lobe_product_q[2*lobe]) + 34'(lobe_product_q[2*lobe+1]);
    end
  end

  // stage 6: phase lock numerator and denominator
  logic signed [34:0] pli_num_q;
  logic [33:0] pli_den_q;

  always_ff @(posedge clk) begin
    if (ctx_q[5].envelope) begin
      pli_num_q <= 35'(lobe_num5_q[0]) + 35'(lobe_num5_q[1]);
      pli_den_q <= 34'(lobe_den5_q[0] + lobe_den5_q[1]);
    end else begin
      pli_num_q <= 35'(pli_num5_q);
      pli_den_q <= pli_den5_q;
    end
  end

  // phase lock quotient
  logic signed [DISC_W-1:0] pli_quotient;

  rb_comb_div u_pli_div (
      .clk        (clk),
      .numerator  (pli_num_q),
      .denominator(pli_den_q),
      .quotient   (pli_quotient)
  );

  // prompt angle and envelope, lobe angles and envelopes
  logic signed [ANGLE_W-1:0] angle;
  logic [16:0] magnitude;
  logic signed [ANGLE_W-1:0] lobe_angle[N_LOBES];
  logic [16:0] lobe_magnitude[N_LOBES];
  logic [4:0] prompt_shift_d_q[StageCordicIn+1:StageCordicOut];
  logic [4:0] lobe_shift_d_q[StageCordicIn+1:StageCordicOut];

  rb_comb_cordic u_cordic (
      .clk      (clk),
      .x_in     (prompt_s_q[0]),
      .y_in     (prompt_s_q[1]),
      .angle    (angle),
      .magnitude(magnitude)
  );

  for (genvar lobe = 0; lobe < N_LOBES; lobe++) begin : g_lobe_cordic
    rb_comb_cordic u_cordic (
        .clk      (clk),
        .x_in     (lobe_s_q[2*lobe]),
        .y_in     (lobe_s_q[2*lobe+1]),
        .angle    (lobe_angle[lobe]),
        .magnitude(lobe_magnitude[lobe])
    );
  end

  always_ff @(posedge clk) begin
    prompt_shift_d_q[StageCordicIn+1] <= prompt_shift3_q;
    lobe_shift_d_q[StageCordicIn+1]   <= lobe_shift3_q;
    for (int stage = StageCordicIn + 2; stage <= StageCordicOut; stage++) begin
      prompt_shift_d_q[stage] <= prompt_shift_d_q[stage-1];
      lobe_shift_d_q[stage]   <= lobe_shift_d_q[stage-1];
    end
  end

  // per-channel state
  logic [MAX_CHANNELS-1:0] seen_q;
  logic ram_en;
  logic ram_we;
  logic [$clog2(StateDepth)-1:0] ram_addr;
  logic [StateWidth-1:0] ram_wdata;
  logic [StateWidth-1:0] ram_rdata;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      if (valid_q[StageWrite]) seen_q[ctx_q[StageWrite].ch] <= 1'b1;
      if (clear) seen_q[clear_ch] <= 1'b0;
    end
  end

  // stage 22: state, envelope and carrier discriminators
  state_t state_q;
  logic first_q;
  logic restart_q;
  logic no_prev;
  logic signed [ANGLE_W-1:0] angle_q;
  logic signed [ANGLE_W-1:0] lobe_angle_q[N_LOBES];
  logic [16:0] magnitude_q;
  logic [17:0] lobe_magnitude_q;
  logic [4:0] prompt_shift22_q;
  logic [4:0] lobe_shift22_q;

  always_ff @(posedge clk) begin
    state_q <= state_t'(ram_rdata);
    first_q <= !seen_q[ctx_q[StageCordicOut].ch] || ram_rdata[1:0] != ctx_q[StageCordicOut].gen;
    angle_q <= angle;
    lobe_angle_q <= lobe_angle;
    magnitude_q <= magnitude;
    lobe_magnitude_q <= 18'(lobe_magnitude[0]) + 18'(lobe_magnitude[1]);
    prompt_shift22_q <= prompt_shift_d_q[StageCordicOut];
    lobe_shift22_q <= lobe_shift_d_q[StageCordicOut];
  end

  // a change between the envelope and the other forms only drops the previous angles
  assign restart_q = first_q || state_q.count == '0;
  assign no_prev   = restart_q || state_q.envelope != ctx_q[22].envelope;

  // stage 23
  logic [15:0] envelope_q;
  logic signed [ANGLE_W-1:0] pll_q;
  logic signed [ANGLE_W-1:0] fll_q;
  logic prev_valid_q;
  logic [15:0] seq_q;
  state_t state23_q;
  logic restart23_q;
  logic [5:0] envelope_shift;
  logic [63:0] envelope_wide;
  logic signed [ANGLE_W-1:0] angle_step;
  logic signed [ANGLE_W-1:0] lobe_step[N_LOBES];
  logic signed [ANGLE_W-1:0] lobe_fll_q[N_LOBES];

  function automatic logic signed [ANGLE_W-1:0] fold(input logic signed [ANGLE_W-1:0] value);
    if (value >= 16'sd16384) return value - 16'sh8000;
    if (value < -16'sd16384) return value + 16'sh8000;
    return value;
  endfunction

  always_comb begin
    envelope_shift = 6'd9 + 6'(ctx_q[22].ms_log2);
    if (ctx_q[22].envelope) begin
      envelope_wide = (64'(lobe_magnitude_q) << lobe_shift22_q) >> (envelope_shift + 6'd1);
    end else begin
      envelope_wide = (64'(magnitude_q) << prompt_shift22_q) >> envelope_shift;
    end
    angle_step   = angle_q - state_q.angle;
    lobe_step[0] = lobe_angle_q[0] - state_q.angle;
    lobe_step[1] = lobe_angle_q[1] - state_q.angle_b;
  end

  always_ff @(posedge clk) begin
    envelope_q <= envelope_wide > 64'd65535 ? 16'hffff : envelope_wide[15:0];
    pll_q <= ctx_q[22].four_quad ? angle_q : fold(angle_q);
    prev_valid_q <= !no_prev;
    if (no_prev) fll_q <= '0;
    else fll_q <= ctx_q[22].four_quad ? angle_step : fold(angle_step);
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      lobe_fll_q[lobe] <= ctx_q[22].four_quad ? lobe_step[lobe] : fold(lobe_step[lobe]);
    end
    seq_q <= first_q ? '0 : state_q.seq;
    state23_q <= state_q;
    restart23_q <= restart_q;
  end

  // C/N0 estimate, stages 24 to 32
  logic [23:0] mean_q;
  logic [31:0] variance_q;
  logic [15:0] cn0_q;

  rb_comb_cn0 u_cn0 (
      .clk          (clk),
      .restart      (restart23_q),
      .envelope     (envelope_q),
      .mean_prev    (state23_q.mean),
      .variance_prev(state23_q.variance),
      .ms_log2      (ctx_q[23].ms_log2),
      .mean         (mean_q),
      .variance     (variance_q),
      .cn0          (cn0_q)
  );

  // stage 25: lock filter difference
  logic signed [16:0] lock_diff_q;
  logic signed [15:0] lock_base_q;

  always_ff @(posedge clk) begin
    lock_base_q <= restart_d_q[24] ? pli_quotient : signed'(state_d_q[24].lock_filter);
    lock_diff_q <= restart_d_q[24] ? '0 :
        17'(pli_quotient) - 17'(signed'(state_d_q[24].lock_filter));
  end

  // stage 26: lock filter
  logic signed [15:0] lock_filter_q;

  always_ff @(posedge clk) begin
    lock_filter_q <= 16'(17'(lock_base_q) + (lock_diff_q >>> 4));
  end

  // stage 27: phase lock compare
  logic phase_above_q;

  always_ff @(posedge clk) begin
    phase_above_q <= lock_filter_q > signed'(ctx_q[26].pli_threshold);
  end

  always_ff @(posedge clk) begin
    state_d_q[24] <= state23_q;
    restart_d_q[24] <= restart23_q;
    pll_d_q[24] <= pll_q;
    if (ctx_q[23].envelope && prev_valid_q) begin
      fll_d_q[24] <= 16'((17'(lobe_fll_q[0]) + 17'(lobe_fll_q[1])) >>> 1);
    end else begin
      fll_d_q[24] <= fll_q;
    end
    prev_valid_d_q[24] <= prev_valid_q;
    seq_d_q[24] <= seq_q;
    angle_d_q[23] <= ctx_q[22].envelope ? lobe_angle_q[0] : angle_q;
    angle_b_d_q[23] <= lobe_angle_q[1];
    for (int stage = 25; stage <= StageWrite; stage++) begin
      state_d_q[stage] <= state_d_q[stage-1];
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

    mean_d_q[26] <= mean_q;
    for (int stage = 27; stage <= StageWrite; stage++) mean_d_q[stage] <= mean_d_q[stage-1];

    variance_d_q[29] <= variance_q;
    for (int stage = 30; stage <= StageWrite; stage++) begin
      variance_d_q[stage] <= variance_d_q[stage-1];
    end

    lock_filter_d_q[27] <= lock_filter_q;
    for (int stage = 28; stage <= StageWrite; stage++) begin
      lock_filter_d_q[stage] <= lock_filter_d_q[stage-1];
    end

    phase_above_d_q[28] <= phase_above_q;
    for (int stage = 29; stage <= StageWrite; stage++) begin
      phase_above_d_q[stage] <= phase_above_d_q[stage-1];
    end

    cn0_d_q[33] <= cn0_q;
  end

  // stage 33: results and state write
  logic [4:0] count_next;
  logic warm;
  state_t state33;

  always_comb begin
    state33 = state_d_q[StageWrite];
    count_next = restart_d_q[StageWrite] ? 5'd1 :
        (state33.count >= 5'(WarmDumps) ? 5'(WarmDumps) : state33.count + 5'd1);
    warm = count_next >= 5'(WarmDumps);

    state_write = state33;
    state_write.gen = ctx_q[StageWrite].gen;
    state_write.seq = seq_d_q[StageWrite] + 16'd1;
    state_write.envelope = ctx_q[StageWrite].envelope;
    state_write.count = count_next;
    state_write.angle = angle_d_q[StageWrite];
    state_write.angle_b = angle_b_d_q[StageWrite];
    state_write.mean = mean_d_q[StageWrite];
    state_write.variance = variance_d_q[StageWrite];
    state_write.lock_filter = lock_filter_d_q[StageWrite];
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
    out_cn0 = cn0_d_q[StageWrite];
    out_phase_lock = warm && phase_above_d_q[StageWrite];
    out_code_lock = warm && (cn0_d_q[StageWrite][15:8] >= ctx_q[StageWrite].cn0_threshold);
    out_prev_valid = prev_valid_d_q[StageWrite];
  end

endmodule
