module rb_comb_split
  import rb_pkg::*;
#(
    parameter int SLOT_INDEX_W = 2
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic        [ SLOT_INDEX_W-1:0] in_slot,
    input  logic signed [        SUM_W-1:0] in_sc_offset,
    input  logic        [ LOBE_RATIO_W-1:0] in_lobe_ratio,
    input  logic        [      ANGLE_W-1:0] in_lobe_phase,
    input  logic        [      ANGLE_W-1:0] in_calibration,
    output logic        [ SLOT_INDEX_W-1:0] read_slot,
    input  lobe_sums_t                      read_sums,
    output logic        [ SLOT_INDEX_W-1:0] collect_slot,
    input  logic                            collect_quad,
    output logic                            out_valid,
    output logic        [ SLOT_INDEX_W-1:0] out_slot,
    output logic        [ COMB_SHIFT_W-1:0] out_shift,
    output logic signed [COMB_SCALED_W-1:0] out_rotated    [N_LOBES][3][2],
    output logic signed [COMB_SCALED_W-1:0] out_prompt_sum [      2],
    output logic signed [COMB_SCALED_W-1:0] out_prompt_diff[      2],
    output logic signed [COMB_SCALED_W-1:0] out_data_sum,
    output logic signed [COMB_SCALED_W-1:0] out_data_lobe  [N_LOBES]
);

  // rotated taps in feed order
  localparam int Feeds = 4;
  localparam int FeedEarly = 0;
  localparam int FeedPrompt = 1;
  localparam int FeedLate = 2;
  localparam int FeedData = 3;
  localparam int RotateLatency = 18;
  localparam tap_t FeedTap[Feeds] = '{TAP_E, TAP_P, TAP_L, TAP_DP};
  localparam int FeedW = $clog2(Feeds);
  // one bit more headroom than the other groups, for the rotation's growth
  localparam int RotateTop = int'(COMB_SCALED_W) - 3;
  localparam int HalfW = SUM_W / 2;
  localparam int HighProductW = HalfW + LOBE_RATIO_W + 1;
  // the subcarrier angle is the offset times the lobe ratio shifted right by 27
  localparam int AngleLsb = 27 - HalfW;
  localparam int RoundSumW = COMB_SCALED_W + 1;

  typedef struct packed {
    logic                    valid;
    logic [FeedW-1:0]        feed;
    logic [SLOT_INDEX_W-1:0] slot;
    logic [COMB_SHIFT_W-1:0] shift;
  } tag_t;

  function automatic logic [SUM_W-1:0] ones_magnitude(input logic signed [SUM_W-1:0] value);
    return value ^ {SUM_W{value[SUM_W-1]}};
  endfunction

  function automatic logic [COMB_SHIFT_W-1:0] block_shift(input logic [SUM_W-1:0] mask);
    int position = -1;
    for (int index = 0; index < SUM_W; index++) begin
      if (mask[index]) position = index;
    end
    return position > RotateTop ? COMB_SHIFT_W'(position - RotateTop) : '0;
  endfunction

  // stage 0: dump fields
  logic valid0_q;
  logic [SLOT_INDEX_W-1:0] slot0_q;
  logic signed [SUM_W-1:0] sc_offset0_q;
  logic [LOBE_RATIO_W-1:0] lobe_ratio0_q;
  logic [ANGLE_W-1:0] half_phase0_q;
  logic [ANGLE_W-1:0] calibration0_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid0_q <= 1'b0;
    else valid0_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      slot0_q        <= in_slot;
      sc_offset0_q   <= in_sc_offset;
      lobe_ratio0_q  <= in_lobe_ratio;
      half_phase0_q  <= in_lobe_phase >> 1;
      calibration0_q <= in_calibration;
    end
  end

  assign read_slot = slot0_q;

  // stage 1: angle partial products
  logic valid1_q;
  logic [COMB_SHIFT_W-1:0] shift1_q;
  logic signed [HighProductW-1:0] product_high_q;
  logic [HalfW-1:0] product_low_q;
  logic [ANGLE_W-1:0] half_phase1_q;
  logic [ANGLE_W-1:0] calibration1_q;
  logic [SUM_W-1:0] rotate_mask;

  always_comb begin
    rotate_mask = '0;
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      for (int feed = 0; feed < Feeds; feed++) begin
        rotate_mask |= ones_magnitude(read_sums[lobe][FeedTap[feed]].i);
        rotate_mask |= ones_magnitude(read_sums[lobe][FeedTap[feed]].q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid1_q <= 1'b0;
    else valid1_q <= valid0_q;
  end

  always_ff @(posedge clk) begin
    shift1_q <= block_shift(rotate_mask);
    product_high_q <= HighProductW'($signed(
        sc_offset0_q[SUM_W-1:HalfW]
    )) * $signed(
        HighProductW'(lobe_ratio0_q)
    );
    product_low_q <= HalfW'((SUM_W'(sc_offset0_q[HalfW-1:0]) * SUM_W'(lobe_ratio0_q)) >> HalfW);
    half_phase1_q <= half_phase0_q;
    calibration1_q <= calibration0_q;
  end

  // stage 2: scaled taps
  logic valid2_q;
  logic [COMB_SHIFT_W-1:0] shift2_q;
  logic signed [COMB_SCALED_W-1:0] scaled2_q[N_LOBES][Feeds][2];
  logic [ANGLE_W-1:0] subcarrier2_q;
  logic [ANGLE_W-1:0] half_phase2_q;
  logic [ANGLE_W-1:0] calibration2_q;
  // verilator lint_off UNUSEDSIGNAL
  // bits below 2^-16 cycle and whole cycles of the subcarrier angle are dropped
  logic signed [HighProductW-1:0] angle_sum;
  // verilator lint_on UNUSEDSIGNAL

  assign angle_sum = product_high_q + $signed(HighProductW'(product_low_q));

  always_ff @(posedge clk) begin
    if (!rst_n) valid2_q <= 1'b0;
    else valid2_q <= valid1_q;
  end

  always_ff @(posedge clk) begin
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      for (int feed = 0; feed < Feeds; feed++) begin
        scaled2_q[lobe][feed][0] <= COMB_SCALED_W'(read_sums[lobe][FeedTap[feed]].i >>> shift1_q);
        scaled2_q[lobe][feed][1] <= COMB_SCALED_W'(read_sums[lobe][FeedTap[feed]].q >>> shift1_q);
      end
    end
    shift2_q <= shift1_q;
    subcarrier2_q <= angle_sum[AngleLsb+:ANGLE_W];
    half_phase2_q <= half_phase1_q;
    calibration2_q <= calibration1_q;
  end

  // stage 3: rotation angles
  logic valid3_q;
  logic [COMB_SHIFT_W-1:0] shift3_q;
  logic [SLOT_INDEX_W-1:0] slot3_q;
  logic signed [COMB_SCALED_W-1:0] held_q[N_LOBES][Feeds][2];
  logic signed [ANGLE_W-1:0] angle_q[N_LOBES];

  always_ff @(posedge clk) begin
    if (!rst_n) valid3_q <= 1'b0;
    else valid3_q <= valid2_q;
  end

  always_ff @(posedge clk) begin
    if (valid2_q) begin
      held_q <= scaled2_q;
      shift3_q <= shift2_q;
      slot3_q <= slot0_q;
      angle_q[0] <= subcarrier2_q - half_phase2_q - calibration2_q;
      angle_q[1] <= half_phase2_q - subcarrier2_q;
    end
  end

  // rotation feeds
  logic feeding_q;
  logic [FeedW-1:0] feed_q;
  tag_t feed_tag;
  tag_t tag_q[RotateLatency];
  logic signed [COMB_SCALED_W-1:0] rotated[N_LOBES][2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feeding_q <= 1'b0;
      feed_q <= '0;
    end else if (valid3_q) begin
      feeding_q <= 1'b1;
      feed_q <= FeedW'(1);
    end else if (feeding_q) begin
      feeding_q <= feed_q != FeedW'(Feeds - 1);
      feed_q <= feed_q + 1'b1;
    end
  end

  assign feed_tag = '{
          valid: valid3_q || feeding_q,
          feed: valid3_q ? '0 : feed_q,
          slot: slot3_q,
          shift: shift3_q
      };

  for (genvar lobe = 0; lobe < N_LOBES; lobe++) begin : g_rotate
    rb_comb_rotate u_rotate (
        .clk     (clk),
        .x_in    (held_q[lobe][feed_tag.feed][0]),
        .y_in    (held_q[lobe][feed_tag.feed][1]),
        .angle_in(angle_q[lobe]),
        .x_out   (rotated[lobe][0]),
        .y_out   (rotated[lobe][1])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < RotateLatency; stage++) tag_q[stage] <= '0;
    end else begin
      tag_q[0] <= feed_tag;
      for (int stage = 1; stage < RotateLatency; stage++) tag_q[stage] <= tag_q[stage-1];
    end
  end

  // rotated tap collection
  tag_t done_tag;
  logic signed [COMB_SCALED_W-1:0] collect_q[N_LOBES][Feeds][2];

  assign done_tag = tag_q[RotateLatency-1];

  always_ff @(posedge clk) begin
    if (done_tag.valid) begin
      for (int lobe = 0; lobe < N_LOBES; lobe++) collect_q[lobe][done_tag.feed] <= rotated[lobe];
    end
  end

  logic collected_q;
  logic [SLOT_INDEX_W-1:0] collected_slot_q;
  logic [COMB_SHIFT_W-1:0] collected_shift_q;
  logic collected_quad_q;

  assign collect_slot = done_tag.slot;

  always_ff @(posedge clk) begin
    if (!rst_n) collected_q <= 1'b0;
    else collected_q <= done_tag.valid && done_tag.feed == FeedW'(FeedData);
  end

  always_ff @(posedge clk) begin
    collected_slot_q  <= done_tag.slot;
    collected_shift_q <= done_tag.shift;
    collected_quad_q  <= collect_quad;
  end

  // lobe sum and difference, data prompt part picked
  logic valid_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_out_q <= 1'b0;
    else valid_out_q <= collected_q;
  end

  always_ff @(posedge clk) begin
    out_slot  <= collected_slot_q;
    out_shift <= collected_shift_q;
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      out_rotated[lobe][0] <= collect_q[lobe][FeedEarly];
      out_rotated[lobe][1] <= collect_q[lobe][FeedPrompt];
      out_rotated[lobe][2] <= collect_q[lobe][FeedLate];
      out_data_lobe[lobe]  <= collect_q[lobe][FeedData][collected_quad_q];
    end
    for (int part = 0; part < 2; part++) begin
      out_prompt_sum[part] <= COMB_SCALED_W'((RoundSumW'(collect_q[1][FeedPrompt][part]) +
                                              RoundSumW'(collect_q[0][FeedPrompt][part])) >>> 1);
      out_prompt_diff[part] <= COMB_SCALED_W'((RoundSumW'(collect_q[1][FeedPrompt][part]) -
                                               RoundSumW'(collect_q[0][FeedPrompt][part])) >>> 1);
    end
    out_data_sum <= COMB_SCALED_W'((RoundSumW'(collect_q[1][FeedData][collected_quad_q]) +
                                    RoundSumW'(collect_q[0][FeedData][collected_quad_q])) >>> 1);
  end

  assign out_valid = valid_out_q;

endmodule
