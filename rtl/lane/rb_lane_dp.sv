module rb_lane_dp
  import rb_pkg::*;
  import rb_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                             issue_valid,
    input  logic                             issue_bank,
    input  logic     [      GROUP_IDX_W-1:0] issue_group,
    input  csample_t [SAMPLES_PER_CYCLE-1:0] issue_samples,
    input  logic                             issue_overrun,
    output logic                             stall,

    input lane_pass_t [N_BANKS-1:0]                     bank,
    input logic       [N_BANKS-1:0][  WINDOW_CHIPS-1:0] pilot_chips,
    input logic       [N_BANKS-1:0][  WINDOW_CHIPS-1:0] data_chips,
    input logic       [N_BANKS-1:0][SEC_NEIGHBOURS-1:0] sec_pilot,
    input logic       [N_BANKS-1:0][SEC_NEIGHBOURS-1:0] sec_data,

    output logic         out_valid,
    input  logic         out_ready,
    output logic         out_bank,
    output pass_result_t out_result
);

  localparam int unsigned S = SAMPLES_PER_CYCLE;
  localparam int unsigned PROMPT = int'(TAP_P);
  localparam int unsigned DATA = int'(TAP_DP);
  localparam int unsigned LAST_STAGE = 7;

  typedef logic signed [WIPED_W-1:0] wiped_t;
  typedef logic signed [2*TRIG_W-2:0] product_t;
  typedef logic signed [GROUP_SUM_W-1:0] group_sum_t;

  assign stall = out_valid && !out_ready;

  // group control through the stages
  logic [LAST_STAGE:1] stage_valid;
  logic [LAST_STAGE:1] stage_first;
  logic [LAST_STAGE:1] stage_last;
  logic [LAST_STAGE:1] stage_bank;
  logic [LAST_STAGE:1] stage_overrun;
  logic [GROUP_IDX_W-1:0] stage_group[LAST_STAGE:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (!stall) begin
      stage_valid <= {stage_valid[LAST_STAGE-1:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      stage_first   <= {stage_first[LAST_STAGE-1:1], issue_group == '0};
      stage_last    <= {stage_last[LAST_STAGE-1:1], issue_group == GROUP_IDX_W'(GROUPS - 1)};
      stage_bank    <= {stage_bank[LAST_STAGE-1:1], issue_bank};
      stage_overrun <= {stage_overrun[LAST_STAGE-1:1], issue_overrun};
      stage_group[1] <= issue_group;
      for (int k = 2; k <= LAST_STAGE; k++) begin
        stage_group[k] <= stage_group[k-1];
      end
    end
  end

  // stage 1: per-group phase accumulators
  // verilator lint_off UNUSEDSIGNAL
  // own pass fields only
  lane_pass_t                                 issue_pass;
  // verilator lint_on UNUSEDSIGNAL
  logic       [           S-1:0][PHASE_W-1:0] pass_phi_step;
  logic       [           S-1:0][ RATE_W-1:0] pass_code_step;
  logic       [SAMPLE_IDX_W-1:0]              pass_code_step4_hi;
  logic       [     PHASE_W-1:0]              phi_group;
  logic       [ CHIP_FRAC_W-1:0]              code_lo;
  logic                                       code_carry;
  logic       [      Q_HI_W-1:0]              code_hi_part;
  csample_t   [           S-1:0]              samples_1;

  assign issue_pass = bank[issue_bank];

  // the steps of a pass are taken from its bank at group 0 and read from these registers by
  // stages 1 and 2, so the bank select stays off the phase and code adds
  always_ff @(posedge clk) begin
    if (!stall && issue_valid) begin
      samples_1 <= issue_samples;
      if (issue_group == '0) begin
        pass_phi_step      <= issue_pass.phi_step;
        pass_code_step     <= issue_pass.code_step;
        pass_code_step4_hi <= issue_pass.code_step4_hi;
        phi_group          <= issue_pass.phi0;
        code_lo            <= issue_pass.frac0;
        code_carry         <= 1'b0;
        code_hi_part       <= '0;
      end else begin
        phi_group <= phi_group + pass_phi_step[S-1];
        {code_carry, code_lo} <= {1'b0, code_lo} + {1'b0, pass_code_step[S-1]};
        code_hi_part <= code_hi_part + {{(Q_HI_W - SAMPLE_IDX_W) {1'b0}}, pass_code_step4_hi} +
                        {{(Q_HI_W - 1) {1'b0}}, code_carry};
      end
    end
  end

  // stage 2: per-sample phases
  logic     [     S-1:0][    PHASE_W-1:0] phi_2;
  logic     [     S-1:0][CHIP_FRAC_W-1:0] lo_2;
  logic     [     S-1:0]                  carry_2;
  logic     [Q_HI_W-1:0]                  hi_2;
  csample_t [     S-1:0]                  samples_2;

  always_ff @(posedge clk) begin
    if (!stall) begin
      samples_2 <= samples_1;
      hi_2 <= code_hi_part + {{(Q_HI_W - 1) {1'b0}}, code_carry};
      phi_2[0] <= phi_group;
      lo_2[0] <= code_lo;
      carry_2[0] <= 1'b0;
      for (int s = 1; s < S; s++) begin
        phi_2[s] <= phi_group + pass_phi_step[s-1];
        {carry_2[s], lo_2[s]} <= {1'b0, code_lo} + {1'b0, pass_code_step[s-1]};
      end
    end
  end

  // stage 3: tap positions
  // verilator lint_off UNUSEDSIGNAL
  lane_pass_t                                                  pass_2;
  // verilator lint_on UNUSEDSIGNAL
  logic        [      S-1:0][N_PILOT_TAPS-1:0][     REL_W-1:0] rel_3;
  logic        [      S-1:0][N_PILOT_TAPS-1:0][FRAC_TOP_W-1:0] frac8_3;
  logic        [      S-1:0][ CHIP_FRAC_W-1:0]                 lo_3;
  logic signed [ TRIG_W-1:0]                                   cos_3    [S];
  logic signed [ TRIG_W-1:0]                                   sin_3    [S];
  logic signed [LEVEL_W-1:0]                                   level_i_3[S];
  logic signed [LEVEL_W-1:0]                                   level_q_3[S];

  assign pass_2 = bank[stage_bank[2]];

  always_ff @(posedge clk) begin
    logic [OFF_LO_W:0] mid;
    if (!stall) begin
      for (int s = 0; s < S; s++) begin
        lo_3[s] <= lo_2[s];
        {cos_3[s], sin_3[s]} <= trig(phi_2[s][PHASE_W-1-:TRIG_PHASES_LOG2]);
        level_i_3[s] <= {samples_2[s].i, 1'b1};
        level_q_3[s] <= {samples_2[s].q, 1'b1};
        for (int t = 0; t < N_PILOT_TAPS; t++) begin
          mid = {1'b0, lo_2[s][CHIP_FRAC_W-1-:OFF_LO_W]} + {1'b0, pass_2.off_lo[t]};
          frac8_3[s][t] <= mid[OFF_LO_W-1-:FRAC_TOP_W];
          rel_3[s][t] <= hi_2 + {{(REL_W - 1) {1'b0}}, carry_2[s]} +
                         {{(REL_W - OFF_HI_W) {1'b0}}, pass_2.off_hi[t]} +
                         {{(REL_W - 1) {1'b0}}, mid[OFF_LO_W]};
        end
      end
    end
  end

  // stage 4: chips and wipeoff
  // verilator lint_off UNUSEDSIGNAL
  lane_pass_t                           pass_3;
  // verilator lint_on UNUSEDSIGNAL
  logic       [S-1:0][N_PILOT_TAPS-1:0] code_4;
  logic       [S-1:0]                   data_code_4;
  logic       [S-1:0][N_PILOT_TAPS-1:0] sub_4;
  logic       [S-1:0][N_PILOT_TAPS-1:0] prev_4;
  logic       [S-1:0][N_PILOT_TAPS-1:0] next_4;
  logic       [S-1:0][ CHIP_FRAC_W-1:0] lo_4;
  logic       [S-1:0][       REL_W-1:0] rel_prompt_4;
  product_t                             ic_4         [S];
  product_t                             qs_4         [S];
  product_t                             qc_4         [S];
  product_t                             is_4         [S];

  assign pass_3 = bank[stage_bank[3]];

  // chip windows padded to every code of the 9-bit chip index, so that no read passes the end
  localparam int unsigned WindowSlots = 1 << WINDOW_IDX_W;
  logic [N_BANKS-1:0][WindowSlots-1:0] pilot_chips_pad;
  logic [N_BANKS-1:0][WindowSlots-1:0] data_chips_pad;

  for (genvar window = 0; window < N_BANKS; window++) begin : g_window_pad
    assign pilot_chips_pad[window] = WindowSlots'(pilot_chips[window]);
    assign data_chips_pad[window]  = WindowSlots'(data_chips[window]);
  end

  always_ff @(posedge clk) begin
    // verilator lint_off UNUSEDSIGNAL
    // symbol parity only
    logic [SYMBOL_W-1:0] symbol;
    // verilator lint_on UNUSEDSIGNAL
    if (!stall) begin
      for (int s = 0; s < S; s++) begin
        lo_4[s] <= lo_3[s];
        rel_prompt_4[s] <= rel_3[s][PROMPT];
        data_code_4[s] <= data_chips_pad[stage_bank[3]][rel_3[s][PROMPT][WINDOW_IDX_W-1:0]];
        ic_4[s] <= level_i_3[s] * cos_3[s];
        qs_4[s] <= level_q_3[s] * sin_3[s];
        qc_4[s] <= level_q_3[s] * cos_3[s];
        is_4[s] <= level_i_3[s] * sin_3[s];
        for (int t = 0; t < N_PILOT_TAPS; t++) begin
          code_4[s][t] <= pilot_chips_pad[stage_bank[3]][rel_3[s][t][WINDOW_IDX_W-1:0]];
          symbol = SYMBOL_W'(frac8_3[s][t]) * SYMBOL_W'(pass_3.sym_per_chip);
          sub_4[s][t]  <= symbol[FRAC_TOP_W];
          prev_4[s][t] <= rel_3[s][t] < {{(REL_W - EARLY_LIMIT_W) {1'b0}}, pass_3.early_limit};
          next_4[s][t] <= rel_3[s][t] >= pass_3.wrap_limit;
        end
      end
    end
  end

  // stage 5: replica signs and wiped samples
  // verilator lint_off UNUSEDSIGNAL
  lane_pass_t                                  pass_4;
  // verilator lint_on UNUSEDSIGNAL
  logic       [SEC_NEIGHBOURS-1:0]             pilot_sec_4;
  logic       [SEC_NEIGHBOURS-1:0]             data_sec_4;
  logic       [             S-1:0][N_TAPS-1:0] negate_5;
  logic       [             S-1:0]             post_5;
  wiped_t                                      wiped_i_5     [S];
  wiped_t                                      wiped_q_5     [S];
  logic                                        data_en_5;
  logic                                        wrap_any_5;
  logic       [  SAMPLE_IDX_W-1:0]             wrap_sample_5;
  logic       [    CHIP_IDX_W-1:0]             wrap_idx_5;
  logic       [   CHIP_FRAC_W-1:0]             wrap_frac_5;

  assign pass_4 = bank[stage_bank[4]];
  assign pilot_sec_4 = sec_pilot[stage_bank[4]];
  assign data_sec_4 = sec_data[stage_bank[4]];

  always_ff @(posedge clk) begin
    if (!stall) begin
      data_en_5 <= pass_4.data_en;
      wrap_any_5 <= next_4[0][PROMPT] || next_4[1][PROMPT] || next_4[2][PROMPT] ||
                    next_4[3][PROMPT];
      for (int s = 0; s < S; s++) begin
        wiped_i_5[s] <= WIPED_W'(ic_4[s]) + WIPED_W'(qs_4[s]);
        wiped_q_5[s] <= WIPED_W'(qc_4[s]) - WIPED_W'(is_4[s]);
        post_5[s] <= pass_4.boundary && next_4[s][PROMPT];
        for (int t = 0; t < N_PILOT_TAPS; t++) begin
          negate_5[s][t] <= code_4[s][t] ^ sub_4[s][t] ^
              secondary(pilot_sec_4, prev_4[s][t], next_4[s][t]);
        end
        negate_5[s][DATA] <= data_code_4[s] ^ sub_4[s][PROMPT] ^ secondary(
            data_sec_4, prev_4[s][PROMPT], next_4[s][PROMPT]
        );
      end

      // epoch wrap position
      wrap_sample_5 <= SAMPLE_IDX_W'(S - 1);
      wrap_idx_5 <= CHIP_IDX_W'(rel_prompt_4[S-1] - pass_4.wrap_limit);
      wrap_frac_5 <= lo_4[S-1];
      for (int s = S - 2; s >= 0; s--) begin
        if (next_4[s][PROMPT]) begin
          wrap_sample_5 <= SAMPLE_IDX_W'(s);
          wrap_idx_5 <= CHIP_IDX_W'(rel_prompt_4[s] - pass_4.wrap_limit);
          wrap_frac_5 <= lo_4[s];
        end
      end
    end
  end

  // stage 6: replica products
  wiped_t                    term_6        [N_TAPS][N_PARTS][S];
  logic   [           S-1:0] post_6;
  logic                      wrap_any_6;
  logic   [SAMPLE_IDX_W-1:0] wrap_sample_6;
  logic   [  CHIP_IDX_W-1:0] wrap_idx_6;
  logic   [ CHIP_FRAC_W-1:0] wrap_frac_6;

  always_ff @(posedge clk) begin
    if (!stall) begin
      post_6 <= post_5;
      wrap_any_6 <= wrap_any_5;
      wrap_sample_6 <= wrap_sample_5;
      wrap_idx_6 <= wrap_idx_5;
      wrap_frac_6 <= wrap_frac_5;
      for (int t = 0; t < N_TAPS; t++) begin
        for (int s = 0; s < S; s++) begin
          if (t == DATA && !data_en_5) begin
            term_6[t][0][s] <= '0;
            term_6[t][1][s] <= '0;
          end else if (negate_5[s][t]) begin
            term_6[t][0][s] <= -wiped_i_5[s];
            term_6[t][1][s] <= -wiped_q_5[s];
          end else begin
            term_6[t][0][s] <= wiped_i_5[s];
            term_6[t][1][s] <= wiped_q_5[s];
          end
        end
      end
    end
  end

  // stage 7: split group sums
  group_sum_t                    pre_7         [N_TAPS][N_PARTS];
  group_sum_t                    post_7        [N_TAPS][N_PARTS];
  logic                          any_pre_7;
  logic                          any_post_7;
  logic                          wrap_any_7;
  logic       [SAMPLE_IDX_W-1:0] wrap_sample_7;
  logic       [  CHIP_IDX_W-1:0] wrap_idx_7;
  logic       [ CHIP_FRAC_W-1:0] wrap_frac_7;

  always_ff @(posedge clk) begin
    group_sum_t pre_sum;
    group_sum_t post_sum;
    if (!stall) begin
      any_pre_7 <= !(&post_6);
      any_post_7 <= |post_6;
      wrap_any_7 <= wrap_any_6;
      wrap_sample_7 <= wrap_sample_6;
      wrap_idx_7 <= wrap_idx_6;
      wrap_frac_7 <= wrap_frac_6;
      for (int t = 0; t < N_TAPS; t++) begin
        for (int c = 0; c < N_PARTS; c++) begin
          pre_sum  = '0;
          post_sum = '0;
          for (int s = 0; s < S; s++) begin
            if (post_6[s]) begin
              post_sum = post_sum + GROUP_SUM_W'(term_6[t][c][s]);
            end else begin
              pre_sum = pre_sum + GROUP_SUM_W'(term_6[t][c][s]);
            end
          end
          pre_7[t][c]  <= pre_sum;
          post_7[t][c] <= post_sum;
        end
      end
    end
  end

  // stage 8: chunk sums
  always_ff @(posedge clk) begin
    if (!stall && stage_valid[LAST_STAGE]) begin
      for (int t = 0; t < N_TAPS; t++) begin
        for (int c = 0; c < N_PARTS; c++) begin
          if (stage_first[LAST_STAGE]) begin
            out_result.pre[t][c]  <= CHUNK_SUM_W'(pre_7[t][c]);
            out_result.post[t][c] <= CHUNK_SUM_W'(post_7[t][c]);
          end else begin
            out_result.pre[t][c]  <= out_result.pre[t][c] + CHUNK_SUM_W'(pre_7[t][c]);
            out_result.post[t][c] <= out_result.post[t][c] + CHUNK_SUM_W'(post_7[t][c]);
          end
        end
      end

      if (stage_first[LAST_STAGE]) begin
        out_result.overrun_pre <= stage_overrun[LAST_STAGE] && any_pre_7;
        out_result.overrun_post <= stage_overrun[LAST_STAGE] && any_post_7;
        out_result.overrun_any <= stage_overrun[LAST_STAGE];
        out_result.wrap_seen <= 1'b0;
      end else begin
        out_result.overrun_pre <= out_result.overrun_pre ||
            (stage_overrun[LAST_STAGE] && any_pre_7);
        out_result.overrun_post <= out_result.overrun_post ||
            (stage_overrun[LAST_STAGE] && any_post_7);
        out_result.overrun_any <= out_result.overrun_any || stage_overrun[LAST_STAGE];
      end

      if (wrap_any_7 && (stage_first[LAST_STAGE] || !out_result.wrap_seen)) begin
        out_result.wrap_seen <= 1'b1;
        out_result.wrap_offset <= {stage_group[LAST_STAGE], wrap_sample_7};
        out_result.wrap_idx <= wrap_idx_7;
        out_result.wrap_frac <= wrap_frac_7;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_bank  <= 1'b0;
    end else if (!stall) begin
      out_valid <= stage_valid[LAST_STAGE] && stage_last[LAST_STAGE];
      if (stage_valid[LAST_STAGE] && stage_last[LAST_STAGE]) begin
        out_bank <= stage_bank[LAST_STAGE];
      end
    end
  end

  // tap secondary chip
  function automatic logic secondary(input logic [SEC_NEIGHBOURS-1:0] chips, input logic prev,
                                     input logic next);
    if (prev) begin
      return chips[0];
    end else if (next) begin
      return chips[2];
    end
    return chips[1];
  endfunction

endmodule
