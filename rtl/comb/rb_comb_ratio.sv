module rb_comb_ratio
  import rb_pkg::*;
(
    input  logic                        clk,
    input  logic                        dot,
    input  logic                        norm,
    input  logic        [MS_LOG2_W-1:0] ms_log2,
    input  logic signed [COMB_OP_W-1:0] diff         [  N_LOBES][2],
    input  logic signed [COMB_OP_W-1:0] early        [  N_LOBES][2],
    input  logic signed [COMB_OP_W-1:0] late         [  N_LOBES][2],
    input  logic signed [COMB_OP_W-1:0] lobe_prompt  [  N_LOBES][2],
    input  logic signed [COMB_OP_W-1:0] prompt       [        2],
    input  logic signed [COMB_OP_W-1:0] quadrature   [        2],
    input  logic signed [COMB_OP_W-1:0] side         [4*N_LOBES],
    output logic signed [   DISC_W-1:0] code_quotient,
    output logic signed [   DISC_W-1:0] code_raw,
    output logic signed [   DISC_W-1:0] sub_quotient,
    output logic signed [   DISC_W-1:0] side_quotient
);

  localparam int CodeOps = 8;
  localparam int SubcarrierOps = 4;
  localparam int SideOps = 4 * N_LOBES;
  localparam int Pairs = 4;
  localparam int RawBase = 9;
  localparam int RawShift = COMB_SCALED_W - 1;
  // the divider's quotient comes 18 cycles after its operands, the raw code value waits as long
  localparam int RawDelay = 18;
  localparam logic signed [COMB_OP_W-1:0] ScaledMax = (COMB_OP_W'(1) <<< (COMB_SCALED_W - 1)) - 1;

  // bit index of a scaled operand's top magnitude bit, signed for the compare with -1
  localparam int ScaledTop = int'(COMB_SCALED_W) - 2;

  function automatic logic [COMB_OP_W-1:0] ones_magnitude(input logic signed [COMB_OP_W-1:0] value);
    return value ^ {COMB_OP_W{value[COMB_OP_W-1]}};
  endfunction

  function automatic logic [COMB_SHIFT_W-1:0] block_shift(input logic [COMB_OP_W-1:0] mask);
    int top = -1;
    for (int index = 0; index < COMB_OP_W; index++) begin
      if (mask[index]) top = index;
    end
    return top > ScaledTop ? COMB_SHIFT_W'(top - ScaledTop) : '0;
  endfunction

  function automatic logic signed [COMB_SCALED_W-1:0] sat16(
      input logic signed [COMB_OP_W-1:0] value);
    if (value > ScaledMax) return ScaledMax[COMB_SCALED_W-1:0];
    if (value < ~ScaledMax) return ~ScaledMax[COMB_SCALED_W-1:0];
    return value[COMB_SCALED_W-1:0];
  endfunction

  // delayed discriminator type
  logic dot_q[2:5];

  always_ff @(posedge clk) begin
    dot_q[2] <= dot;
    for (int stage = 3; stage <= 5; stage++) dot_q[stage] <= dot_q[stage-1];
  end

  // stage 2: operand groups
  logic signed [COMB_OP_W-1:0] code_op[CodeOps];
  logic signed [COMB_OP_W-1:0] code_op2_q[CodeOps];
  logic signed [COMB_OP_W-1:0] sub_op2_q[SubcarrierOps];
  logic signed [COMB_OP_W-1:0] side_op2_q[SideOps];
  logic [COMB_SHIFT_W-1:0] code_shift_q;
  logic [COMB_SHIFT_W-1:0] sub_shift_q;
  logic [COMB_SHIFT_W-1:0] side_shift_q;
  logic [COMB_OP_W-1:0] code_mask;
  logic [COMB_OP_W-1:0] sub_mask;
  logic [COMB_OP_W-1:0] side_mask;

  always_comb begin
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      for (int part = 0; part < 2; part++) begin
        if (dot) begin
          code_op[2*lobe+part]   = diff[lobe][part];
          code_op[2*lobe+part+4] = lobe_prompt[lobe][part];
        end else begin
          code_op[2*lobe+part]   = early[lobe][part];
          code_op[2*lobe+part+4] = late[lobe][part];
        end
      end
    end
    code_mask = '0;
    for (int index = 0; index < CodeOps; index++) code_mask |= ones_magnitude(code_op[index]);
    sub_mask = ones_magnitude(prompt[0]) | ones_magnitude(prompt[1]) |
        ones_magnitude(quadrature[0]) | ones_magnitude(quadrature[1]);
    side_mask = '0;
    for (int index = 0; index < SideOps; index++) side_mask |= ones_magnitude(side[index]);
  end

  always_ff @(posedge clk) begin
    code_op2_q   <= code_op;
    sub_op2_q[0] <= prompt[0];
    sub_op2_q[1] <= prompt[1];
    sub_op2_q[2] <= quadrature[0];
    sub_op2_q[3] <= quadrature[1];
    side_op2_q   <= side;
    if (!norm) code_shift_q <= COMB_SHIFT_W'(RawBase) + COMB_SHIFT_W'(ms_log2);
    else code_shift_q <= block_shift(code_mask);
    sub_shift_q  <= block_shift(sub_mask);
    side_shift_q <= block_shift(side_mask);
  end

  // stage 3: scaled operands
  logic signed [COMB_SCALED_W-1:0] code_s_q[CodeOps];
  logic signed [COMB_SCALED_W-1:0] sub_s_q[SubcarrierOps];
  logic signed [COMB_SCALED_W-1:0] side_s_q[SideOps];

  always_ff @(posedge clk) begin
    for (int index = 0; index < CodeOps; index++) begin
      code_s_q[index] <= sat16(code_op2_q[index] >>> code_shift_q);
    end
    for (int index = 0; index < SubcarrierOps; index++) begin
      sub_s_q[index] <= sat16(sub_op2_q[index] >>> sub_shift_q);
    end
    for (int index = 0; index < SideOps; index++) begin
      side_s_q[index] <= sat16(side_op2_q[index] >>> side_shift_q);
    end
  end

  // stage 4: products
  logic signed [COMB_PRODUCT_W-1:0] code_product_q[CodeOps];
  logic signed [COMB_PRODUCT_W-1:0] sub_product_q[SubcarrierOps + 2];
  logic signed [COMB_PRODUCT_W-1:0] side_product_q[SideOps];

  always_ff @(posedge clk) begin
    for (int index = 0; index < CodeOps / 2; index++) begin
      code_product_q[index] <= COMB_PRODUCT_W'(code_s_q[index]) *
          COMB_PRODUCT_W'(dot_q[3] ? code_s_q[index+CodeOps/2] : code_s_q[index]);
      code_product_q[index+CodeOps/2] <= COMB_PRODUCT_W'(code_s_q[index+CodeOps/2]) *
          COMB_PRODUCT_W'(code_s_q[index+CodeOps/2]);
    end
    for (int index = 0; index < SubcarrierOps; index++) begin
      sub_product_q[index] <= COMB_PRODUCT_W'(sub_s_q[index]) * COMB_PRODUCT_W'(sub_s_q[index]);
    end
    sub_product_q[SubcarrierOps]   <= COMB_PRODUCT_W'(sub_s_q[0]) * COMB_PRODUCT_W'(sub_s_q[3]);
    sub_product_q[SubcarrierOps+1] <= COMB_PRODUCT_W'(sub_s_q[1]) * COMB_PRODUCT_W'(sub_s_q[2]);
    for (int index = 0; index < SideOps; index++) begin
      side_product_q[index] <= COMB_PRODUCT_W'(side_s_q[index]) * COMB_PRODUCT_W'(side_s_q[index]);
    end
  end

  // stage 5: pair sums
  logic signed [COMB_PAIR_W-1:0] code_pair_q[Pairs];
  logic signed [COMB_PAIR_W-1:0] sub_cross5_q;
  logic signed [COMB_PAIR_W-1:0] sub_den5_q[2];
  logic signed [COMB_PAIR_W-1:0] side_pair_q[Pairs];

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < Pairs; pair++) begin
      code_pair_q[pair] <= COMB_PAIR_W'(code_product_q[2*pair]) + COMB_PAIR_W'(code_product_q[2*pair+1]);
      side_pair_q[pair] <= COMB_PAIR_W'(side_product_q[2*pair]) + COMB_PAIR_W'(side_product_q[2*pair+1]);
    end
    sub_cross5_q  <= COMB_PAIR_W'(sub_product_q[SubcarrierOps]) - COMB_PAIR_W'(sub_product_q[SubcarrierOps+1]);
    sub_den5_q[0] <= COMB_PAIR_W'(sub_product_q[0]) + COMB_PAIR_W'(sub_product_q[1]);
    sub_den5_q[1] <= COMB_PAIR_W'(sub_product_q[2]) + COMB_PAIR_W'(sub_product_q[3]);
  end

  // stage 6: numerators and denominators
  // the four-term sums are one carry-save level in front of a single carry-propagate add
  logic signed [COMB_NUM_W-1:0] code_num_q, sub_num_q, side_num_q;
  logic [COMB_PAIR_W-1:0] code_den_q, sub_den_q, side_den_q;

  always_ff @(posedge clk) begin
    if (dot_q[5]) begin
      code_num_q <= COMB_NUM_W'(code_pair_q[0]) + COMB_NUM_W'(code_pair_q[1]);
      code_den_q <= COMB_PAIR_W'(code_pair_q[2] + code_pair_q[3]);
    end else begin
      code_num_q <= COMB_NUM_W'(code_pair_q[0]) + COMB_NUM_W'(code_pair_q[1]) - COMB_NUM_W'(code_pair_q[2]) -
          COMB_NUM_W'(code_pair_q[3]);
      code_den_q <= COMB_PAIR_W'(code_pair_q[0] + code_pair_q[1] + code_pair_q[2] + code_pair_q[3]);
    end
    sub_num_q <= COMB_NUM_W'(sub_cross5_q) <<< 1;
    sub_den_q <= COMB_PAIR_W'(sub_den5_q[0] + sub_den5_q[1]);
    side_num_q <= COMB_NUM_W'(side_pair_q[0]) + COMB_NUM_W'(side_pair_q[1]) - COMB_NUM_W'(side_pair_q[2]) -
        COMB_NUM_W'(side_pair_q[3]);
    side_den_q <= COMB_PAIR_W'(side_pair_q[0] + side_pair_q[1] + side_pair_q[2] + side_pair_q[3]);
  end

  // unnormalized code discriminator
  logic signed [DISC_W-1:0] code_raw_q[1:RawDelay];

  always_ff @(posedge clk) begin
    code_raw_q[1] <= sat16(COMB_OP_W'(code_num_q >>> RawShift));
    for (int step = 2; step <= RawDelay; step++) code_raw_q[step] <= code_raw_q[step-1];
  end

  assign code_raw = code_raw_q[RawDelay];

  // quotients
  rb_comb_div u_code_div (
      .clk        (clk),
      .numerator  (code_num_q),
      .denominator(code_den_q),
      .quotient   (code_quotient)
  );

  rb_comb_div u_sub_div (
      .clk        (clk),
      .numerator  (sub_num_q),
      .denominator(sub_den_q),
      .quotient   (sub_quotient)
  );

  rb_comb_div u_side_div (
      .clk        (clk),
      .numerator  (side_num_q),
      .denominator(side_den_q),
      .quotient   (side_quotient)
  );

endmodule
