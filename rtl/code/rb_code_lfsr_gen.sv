module rb_code_lfsr_gen
  import rb_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    // verilator lint_off UNUSEDSIGNAL
    // RAM fields unused here
    input  code_slot_t                     slot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [  CHIP_IDX_W-1:0] first_chip,
    input  logic        [  CHIP_IDX_W-1:0] capture_chip,
    input  logic        [CHIP_BEATS_W-1:0] beats,
    input  lfsr_state_t                    first_state,
    output logic                           out_valid,
    input  logic                           out_ready,
    output logic        [   CHIP_BEAT-1:0] out_bits,
    output lfsr_state_t                    capture_state
);

  localparam int Step = 8;
  localparam int StepWidth = 3;
  localparam int GroupsPerBeat = CHIP_BEAT / Step;
  localparam int GroupSelectWidth = 2;
  localparam int GroupWidth = 6;
  localparam int StagesWidth = $clog2(LFSR_W + 1);

  typedef enum logic [1:0] {
    GEN_IDLE,
    GEN_SETUP,
    GEN_REMAINDER,
    GEN_RUN
  } gen_state_t;

  gen_state_t                       state_q;
  logic        [        LFSR_W-1:0] taps_a_q;
  logic        [        LFSR_W-1:0] taps_b_q;
  logic        [        LFSR_W-1:0] out_a_q;
  logic        [        LFSR_W-1:0] out_b_q;
  logic        [        LFSR_W-1:0] mask_a_q;
  logic        [        LFSR_W-1:0] mask_b_q;
  logic        [        LFSR_W-1:0] init_a_q;
  logic        [        LFSR_W-1:0] init_b_q;
  logic        [    CHIP_IDX_W-1:0] length_q;
  logic        [    CHIP_IDX_W-1:0] short_q;
  logic        [        LFSR_W-1:0] reg_a_q;
  logic        [        LFSR_W-1:0] reg_b_q;
  logic        [    CHIP_IDX_W-1:0] to_wrap_q;
  logic        [    CHIP_IDX_W-1:0] to_short_q;
  logic        [    CHIP_IDX_W-1:0] length_minus_step_q;
  logic        [      CHIP_IDX_W:0] short_minus_step_q;
  logic        [      CHIP_IDX_W:0] capture_diff_q;
  logic        [    CHIP_IDX_W-1:0] capture_pos_q;
  logic        [    GroupWidth-1:0] group_q;
  logic        [    GroupWidth-1:0] last_group_q;
  logic        [CHIP_BEAT-Step-1:0] partial_q;
  logic                             out_valid_q;
  logic        [     CHIP_BEAT-1:0] out_bits_q;
  lfsr_state_t                      capture_q;

  logic                             short_enable;
  logic                             remainder_done;
  logic        [    CHIP_IDX_W-1:0] remainder;
  logic                             run;
  logic        [        LFSR_W-1:0] chain_a             [Step+1];
  logic        [        LFSR_W-1:0] chain_b             [Step+1];
  logic        [          Step-1:0] chips;
  logic        [          Step-1:0] wrap;
  logic        [          Step-1:0] restart;
  logic        [     StepWidth-1:0] wrap_at;
  logic        [     StepWidth-1:0] restart_last;
  logic                             group_end_of_beat;

  function automatic logic [LFSR_W-1:0] lfsr_step(
      input logic [LFSR_W-1:0] value, input logic [LFSR_W-1:0] taps, input logic [LFSR_W-1:0] mask);
    return {value[LFSR_W-2:0], ^(value & taps)} & mask;
  endfunction

  function automatic logic [LFSR_W-1:0] length_mask(input logic [StagesWidth-1:0] stages);
    logic [LFSR_W-1:0] mask;
    for (int bit_index = 0; bit_index < LFSR_W; bit_index++) begin
      mask[bit_index] = bit_index < int'(stages);
    end
    return mask;
  endfunction

  assign short_enable = short_q != '0;

  rb_code_rem u_rem (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .dividend (first_chip),
      .divisor  (slot.short_len_a),
      .done     (remainder_done),
      .remainder(remainder)
  );

  // eight chips a cycle
  always_comb begin
    logic earlier;
    logic periodic;

    chain_a[0] = reg_a_q;
    chain_b[0] = reg_b_q;
    restart = '0;
    wrap = '0;
    chips = '0;
    wrap_at = '0;
    restart_last = '0;

    for (int k = 0; k < Step; k++) begin
      chips[k] = ^(chain_a[k] & out_a_q) ^ ^(chain_b[k] & out_b_q);
      wrap[k]  = to_wrap_q == CHIP_IDX_W'(k);

      earlier  = 1'b0;
      periodic = 1'b0;
      for (int j = 0; j < k; j++) begin
        earlier = earlier | restart[j];
        if (short_q == CHIP_IDX_W'(k - j)) periodic = periodic | restart[j];
      end

      restart[k] = wrap[k] ||
          (short_enable && ((!earlier && to_short_q == CHIP_IDX_W'(k)) || periodic));
      chain_a[k+1] = restart[k] ? init_a_q : lfsr_step(chain_a[k], taps_a_q, mask_a_q);
      chain_b[k+1] = wrap[k] ? init_b_q : lfsr_step(chain_b[k], taps_b_q, mask_b_q);

      if (wrap[k]) wrap_at = StepWidth'(k);
      if (restart[k]) restart_last = StepWidth'(k);
    end
  end

  assign run = state_q == GEN_RUN && !(out_valid_q && !out_ready);
  assign group_end_of_beat = group_q[GroupSelectWidth-1:0] == GroupSelectWidth'(GroupsPerBeat - 1);

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= GEN_IDLE;
      out_valid_q <= 1'b0;
    end else begin
      if (out_valid_q && out_ready) out_valid_q <= 1'b0;

      case (state_q)
        GEN_IDLE: if (start) state_q <= GEN_SETUP;
        GEN_SETUP: state_q <= short_enable ? GEN_REMAINDER : GEN_RUN;
        GEN_REMAINDER: if (remainder_done) state_q <= GEN_RUN;
        GEN_RUN: begin
          if (run && group_end_of_beat) out_valid_q <= 1'b1;
          if (run && group_q == last_group_q) state_q <= GEN_IDLE;
        end
        default: state_q <= GEN_IDLE;
      endcase
    end
  end

  // setup
  always_ff @(posedge clk) begin
    if (start) begin
      taps_a_q <= slot.taps_a;
      taps_b_q <= slot.taps_b;
      out_a_q <= slot.out_a;
      out_b_q <= slot.out_b;
      mask_a_q <= length_mask(slot.lfsr_len_a);
      mask_b_q <= length_mask(slot.lfsr_len_b);
      init_a_q <= slot.init_a & length_mask(slot.lfsr_len_a);
      init_b_q <= slot.init_b & length_mask(slot.lfsr_len_b);
      length_q <= slot.length;
      short_q <= slot.short_len_a;
      length_minus_step_q <= slot.length - CHIP_IDX_W'(Step);
      short_minus_step_q <= {1'b0, slot.short_len_a} - (CHIP_IDX_W + 1)'(Step);
      capture_diff_q <= {1'b0, capture_chip} - {1'b0, first_chip};
      last_group_q <= GroupWidth'({beats, GroupSelectWidth'(0)} - GroupWidth'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == GEN_SETUP) begin
      capture_pos_q <= capture_diff_q[CHIP_IDX_W] ? capture_diff_q[CHIP_IDX_W-1:0] + length_q
                                                  : capture_diff_q[CHIP_IDX_W-1:0];
    end
  end

  // state and restart distances
  always_ff @(posedge clk) begin
    if (start) begin
      reg_a_q   <= first_state.a;
      reg_b_q   <= first_state.b;
      group_q   <= '0;
      to_wrap_q <= slot.length + ~first_chip;
    end else if (state_q == GEN_REMAINDER && remainder_done) begin
      to_short_q <= short_q + ~remainder;
    end else if (run) begin
      reg_a_q <= chain_a[Step];
      reg_b_q <= chain_b[Step];
      group_q <= group_q + GroupWidth'(1);
      to_wrap_q <= |wrap ? length_minus_step_q + CHIP_IDX_W'(wrap_at) :
          to_wrap_q - CHIP_IDX_W'(Step);
      to_short_q <= |restart ? CHIP_IDX_W'(short_minus_step_q + (CHIP_IDX_W + 1)'(restart_last)) :
          to_short_q - CHIP_IDX_W'(Step);
    end
  end

  // beat assembly and capture
  always_ff @(posedge clk) begin
    if (run) begin
      if (group_end_of_beat) begin
        out_bits_q <= {chips, partial_q};
      end else begin
        partial_q[group_q[GroupSelectWidth-1:0]*Step+:Step] <= chips;
      end

      if ((CHIP_IDX_W - StepWidth)'(group_q) == capture_pos_q[CHIP_IDX_W-1:StepWidth]) begin
        capture_q <= '{
            b: chain_b[{1'b0, capture_pos_q[StepWidth-1:0]}],
            a: chain_a[{1'b0, capture_pos_q[StepWidth-1:0]}]
        };
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_bits = out_bits_q;
  assign capture_state = capture_q;

endmodule
