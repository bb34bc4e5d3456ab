// verilator lint_off UNUSEDSIGNAL
// the harness reads only the sums and the wrap fields of the results
module rb_lane_split_formal
  import rb_pkg::*;
  import rb_lane_pkg::*;
#(
    parameter int unsigned MAX_GROUPS = 2
) (
    input logic clk,

    // free stimulus: issue timing, result backpressure and the pass
    input logic                    issue_want,
    input logic                    out_ready,
    input logic       [RATE_W-1:0] code_rate,
    input lane_pass_t              pass_in
);

  localparam int unsigned GroupW = $clog2(MAX_GROUPS + 1);
  localparam int unsigned RateLimit = (1 << 30) + (1 << 16);
  localparam int unsigned PosW = CHIP_FRAC_W + REL_W;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // the chunk: groups 0 to groups - 2, then the last group of a full chunk
  logic [GroupW-1:0] groups;
  always_ff @(posedge clk) groups <= groups;
  always_comb assume (groups >= GroupW'(2) && groups <= GroupW'(MAX_GROUPS));

  // one pass of zero samples, zero carrier phase and all-zero chips; only the code position
  // decides the split
  lane_pass_t pass;
  logic [RATE_W+1:0] rate4;

  assign rate4 = {code_rate, 2'b00};

  always_comb begin
    pass = pass_in;
    pass.phi0 = '0;
    pass.phi_step = '0;
    pass.code_step[0] = code_rate;
    pass.code_step[1] = RATE_W'(code_rate * 2);
    pass.code_step[2] = RATE_W'(code_rate * 3);
    pass.code_step[3] = rate4[RATE_W-1:0];
    pass.code_step4_hi = rate4[RATE_W+1:RATE_W];
    pass.off_lo[TAP_P] = OFF_LO_W'(TAP_OFF_MAX);
    pass.off_hi[TAP_P] = OFF_HI_W'(TAP_OFF_MAX >> OFF_LO_W);
    pass.data_en = 1'b1;
    pass.sym_per_chip = '0;
  end

  // the phase and rate are taken in steps of 2^-10 chip, the resolution of the tap offsets, so
  // the proof looks at the carries above it
  always_comb begin
    assume (code_rate <= RATE_W'(RateLimit));
    assume (code_rate[CHIP_FRAC_W-OFF_LO_W-1:0] == '0);
    assume (pass.frac0[CHIP_FRAC_W-OFF_LO_W-1:0] == '0);
  end

  // pass constants stay fixed for the chunk
  lane_pass_t pass_q;
  logic held_q;

  always_ff @(posedge clk) begin
    held_q <= 1'b1;
    if (!held_q) pass_q <= pass;
  end

  always_comb if (held_q) assume (pass == pass_q);

  // datapath
  logic issue_valid;
  logic [GROUP_IDX_W-1:0] issue_group;
  logic stall;
  logic out_valid;
  logic out_bank;
  pass_result_t out_result;
  logic [GroupW-1:0] issued_q;
  logic done_q;

  assign issue_valid = rst_n && issue_want && issued_q < groups;
  assign issue_group = issued_q == groups - GroupW'(1) ? GROUP_IDX_W'(GROUPS - 1) :
      GROUP_IDX_W'(issued_q);

  rb_lane_dp u_dp (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (issue_valid),
      .issue_bank   (1'b0),
      .issue_group  (issue_group),
      .issue_samples('0),
      .issue_overrun(1'b0),
      .stall        (stall),
      .bank         ({pass, pass}),
      .pilot_chips  ('0),
      .data_chips   ('0),
      .sec_pilot    ('0),
      .sec_data     ('0),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_bank     (out_bank),
      .out_result   (out_result)
  );

  // reference: the prompt's chip position of every sample from its own wide accumulator
  logic [PosW-1:0] position[SAMPLES_PER_CYCLE];
  logic [REL_W-1:0] rel[SAMPLES_PER_CYCLE];
  logic [SAMPLES_PER_CYCLE-1:0] past_limit;
  logic wrap_q;
  logic [CHUNK_LOG2-1:0] wrap_offset_q;
  logic fire;

  assign fire = issue_valid && !stall;

  logic [PosW-1:0] group_position_q;

  always_comb begin
    for (int s = 0; s < SAMPLES_PER_CYCLE; s++) begin
      position[s] = group_position_q + PosW'(code_rate) * PosW'(s);
      rel[s] = position[s][PosW-1:CHIP_FRAC_W];
      past_limit[s] = rel[s] >= pass.wrap_limit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
      group_position_q <= PosW'(pass.frac0) + (PosW'(TAP_OFF_MAX) << (CHIP_FRAC_W - OFF_LO_W));
      wrap_q <= 1'b0;
      wrap_offset_q <= '0;
      done_q <= 1'b0;
    end else begin
      if (fire) begin
        logic wrap;
        logic [CHUNK_LOG2-1:0] wrap_offset;
        wrap = wrap_q;
        wrap_offset = wrap_offset_q;
        for (int s = 0; s < SAMPLES_PER_CYCLE; s++) begin
          if (past_limit[s] && !wrap) begin
            wrap = 1'b1;
            wrap_offset = {issue_group, 2'(s)};
          end
        end
        issued_q <= issued_q + GroupW'(1);
        group_position_q <= group_position_q + PosW'(code_rate) * PosW'(SAMPLES_PER_CYCLE);
        wrap_q <= wrap;
        wrap_offset_q <= wrap_offset;
      end
      if (out_valid && out_ready) done_q <= 1'b1;
    end
  end

  // the split of each group as it leaves stage 6: the samples from the first one past the
  // epoch on go to the opened integration when the pass has a boundary, and every other
  // sample to the closed one
  localparam int unsigned Stage = 6;

  logic [SAMPLES_PER_CYCLE-1:0] expect_post_q[1:Stage];
  logic expect_wrap_q[1:Stage];
  logic [1:0] expect_sample_q[1:Stage];
  logic [SAMPLES_PER_CYCLE-1:0] expect_post;
  logic [1:0] expect_sample;

  always_comb begin
    expect_sample = 2'd3;
    for (int s = SAMPLES_PER_CYCLE - 1; s >= 0; s--) begin
      expect_post[s] = pass.boundary && past_limit[s];
      if (past_limit[s]) expect_sample = 2'(s);
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      expect_post_q[1]   <= expect_post;
      expect_wrap_q[1]   <= |past_limit;
      expect_sample_q[1] <= expect_sample;
      for (int stage = 2; stage <= Stage; stage++) begin
        expect_post_q[stage]   <= expect_post_q[stage-1];
        expect_wrap_q[stage]   <= expect_wrap_q[stage-1];
        expect_sample_q[stage] <= expect_sample_q[stage-1];
      end
    end
  end

  always_comb begin
    if (rst_n && u_dp.stage_valid[Stage] && !stall) begin
      assert (u_dp.post_6 == expect_post_q[Stage]);
      assert (u_dp.wrap_any_6 == expect_wrap_q[Stage]);
      if (expect_wrap_q[Stage]) assert (u_dp.wrap_sample_6 == expect_sample_q[Stage]);
    end
  end

  // the pass result comes after the chunk's last group and names the first sample past the
  // epoch
  logic check;

  assign check = rst_n && out_valid && !done_q;

  always_comb begin
    if (check) begin
      assert (issued_q == groups);
      assert (out_result.wrap_seen == wrap_q);
      if (wrap_q) assert (out_result.wrap_offset == wrap_offset_q);
    end
  end

  // a boundary inside the last group, and one inside an earlier group
  always_ff @(posedge clk) begin
    cover (check && pass.boundary && wrap_q && wrap_offset_q[CHUNK_LOG2-1:2] == '1 &&
           wrap_offset_q[1:0] != '0);
    cover (check && pass.boundary && wrap_q && wrap_offset_q == CHUNK_LOG2'(2));
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
