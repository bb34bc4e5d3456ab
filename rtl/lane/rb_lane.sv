module rb_lane
  import rb_pkg::*;
  import rb_lane_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // checker messages only
    parameter int unsigned LANE = 0,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned RING_CREDITS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
          rb_job_if.lane          job,
          rb_writeback_if.lane    writeback,
          rb_dump_if.lane         dump,
          rb_ring_rd_if.requester ring,
          rb_chip_if.lane         chip
);

  localparam int unsigned CREDIT_W = $clog2(RING_CREDITS + 1);
  localparam int unsigned FIFO_PTR_W = $clog2(RING_CREDITS);
  localparam int unsigned POINTER_W = $clog2(N_SLOTS) + $clog2(JOB_PASSES);

  logic live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // job slots, filled alternately
  job_t                       slot_job       [N_SLOTS];
  lane_setup_t                slot_setup     [N_SLOTS];
  lfsr_states_t               slot_lfsr      [N_SLOTS];
  logic         [N_SLOTS-1:0] slot_held;
  logic                       writeback_slot;
  logic                       accept_slot;
  logic                       accept;
  logic                       setup_start;
  logic                       setup_slot;
  logic                       setup_busy;
  logic                       setup_done;
  lane_setup_t                setup_result;
  // set-up copy of the job, which keeps the slot select off the set-up multiply
  job_t                       setup_job;

  assign job.ready = rst_n && live && !slot_held[accept_slot] && !setup_start && !setup_busy;
  assign accept = job.valid && job.ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_job[accept_slot] <= job.job;
      setup_job <= job.job;
    end
    if (setup_done) begin
      slot_setup[setup_slot] <= setup_result;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_slot <= 1'b0;
      setup_start <= 1'b0;
      setup_slot  <= 1'b0;
    end else begin
      setup_start <= accept;
      if (accept) begin
        accept_slot <= !accept_slot;
        setup_slot  <= accept_slot;
      end
    end
  end

  rb_lane_setup u_setup (
      .clk   (clk),
      .rst_n (rst_n),
      .start (setup_start),
      .job   (setup_job),
      .busy  (setup_busy),
      .done  (setup_done),
      .result(setup_result)
  );

  // owed work per slot
  logic         [          N_SLOTS-1:0][JOB_PASSES-1:0] need_chip;
  logic         [          N_SLOTS-1:0][JOB_PASSES-1:0] need_ring;
  logic         [          N_SLOTS-1:0][JOB_PASSES-1:0] need_dp;

  // chip request pointer
  logic                                                 chip_slot;
  logic                                                 chip_pass;
  logic                                                 chip_bank;
  logic                                                 chip_load;
  lane_pass_t                                           bank_pass     [     N_BANKS];
  logic         [          N_BANKS-1:0]                 bank_held;
  logic         [          N_BANKS-1:0]                 bank_ready;

  // ring request pointer
  logic                                                 ring_slot;
  logic                                                 ring_pass;
  logic         [WORD_SAMPLES_LOG2-1:0]                 ring_word;
  logic                                                 ring_load;
  logic         [         CREDIT_W-1:0]                 ring_reserved;

  // datapath pointer
  logic                                                 dp_slot;
  logic                                                 dp_pass;
  logic                                                 dp_bank;
  logic         [      GROUP_IDX_W-1:0]                 dp_group;
  logic                                                 dp_issue;
  logic                                                 dp_chips_in;
  logic         [        GROUP_IDX_W:0]                 dp_reach;
  logic                                                 dp_pop;
  logic                                                 dp_stall;

  // datapath results
  logic                                                 out_valid;
  logic                                                 out_ready;
  logic                                                 out_bank;
  pass_result_t                                         out_result;
  pass_result_t                                         result        [     N_LOBES];
  logic                                                 result_full;
  logic                                                 result_slot;
  logic                                                 finish;
  logic                                                 out_accept;

  // ring word buffer
  logic         [      RING_WORD_W-1:0]                 fifo_data     [RING_CREDITS];
  logic         [     RING_CREDITS-1:0]                 fifo_overrun;
  logic         [       FIFO_PTR_W-1:0]                 fifo_wr;
  logic         [       FIFO_PTR_W-1:0]                 fifo_rd;
  logic         [         CREDIT_W-1:0]                 fifo_count;

  // next pass in job order
  function automatic logic [POINTER_W-1:0] next_pass(input logic slot, input logic pass,
                                                     input logic split);
    if (!pass && split) begin
      return {slot, 1'b1};
    end
    return {!slot, 1'b0};
  endfunction

  assign chip_load = need_chip[chip_slot][chip_pass] && !bank_held[chip_bank] && !chip.req_valid;
  assign ring_load = need_ring[ring_slot][ring_pass] && (!ring.req_valid || ring.req_ready) &&
                     (ring_reserved < CREDIT_W'(RING_CREDITS));
  assign dp_issue = need_dp[dp_slot][dp_pass] && dp_chips_in && (fifo_count != '0) && !dp_stall;
  assign dp_pop = dp_issue && (dp_group[WORD_GROUP_W-1:0] == WORD_GROUP_W'(GROUPS_PER_WORD - 1));
  assign out_ready = !result_full;
  assign out_accept = out_valid && out_ready;
  assign finish = result_full && !writeback.valid && !dump.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_chip <= '0;
      need_ring <= '0;
      need_dp   <= '0;
    end else begin
      if (setup_done) begin
        need_chip[setup_slot] <= {slot_job[setup_slot].cfg.lane.split, 1'b1};
        need_ring[setup_slot] <= {slot_job[setup_slot].cfg.lane.split, 1'b1};
        need_dp[setup_slot]   <= {slot_job[setup_slot].cfg.lane.split, 1'b1};
      end
      if (chip_load) begin
        need_chip[chip_slot][chip_pass] <= 1'b0;
      end
      if (ring_load && ring_word == '1) begin
        need_ring[ring_slot][ring_pass] <= 1'b0;
      end
      if (dp_issue && dp_group == GROUP_IDX_W'(GROUPS - 1)) begin
        need_dp[dp_slot][dp_pass] <= 1'b0;
      end
    end
  end

  // job slot release
  // a slot stays held until its writeback is taken, so the scheduler's count of
  // transfers less writebacks never exceeds the two slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_held <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (accept && accept_slot == 1'(s)) begin
          slot_held[s] <= 1'b1;
        end else if (writeback.valid && writeback.ready && writeback_slot == 1'(s)) begin
          slot_held[s] <= 1'b0;
        end
      end
    end
  end

  // chip requests
  job_t                         chip_job;
  lane_setup_t                  chip_setup;
  logic        [CODE_IDX_W-1:0] chip_pilot_code;
  logic        [CODE_IDX_W-1:0] chip_data_code;

  assign chip_job = slot_job[chip_slot];
  assign chip_setup = slot_setup[chip_slot];
  assign chip_pilot_code = {chip_pass, 1'b0};
  assign chip_data_code = {chip_pass, 1'b1};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chip.req_valid <= 1'b0;
      chip_slot <= 1'b0;
      chip_pass <= 1'b0;
      chip_bank <= 1'b0;
    end else begin
      if (chip.req_valid && chip.req_ready) begin
        chip.req_valid <= 1'b0;
      end
      if (chip_load) begin
        chip.req_valid <= 1'b1;
        {chip_slot, chip_pass} <= next_pass(chip_slot, chip_pass, chip_job.cfg.lane.split);
        chip_bank <= !chip_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chip_load) begin
      chip.req_ch <= chip_job.ch;
      chip.req_pilot_slot <= chip_pass ? chip_job.cfg.lane.pilot_slot1 :
                                         chip_job.cfg.lane.pilot_slot0;
      chip.req_data_slot <= chip_pass ? chip_job.cfg.lane.data_slot1 : chip_job.cfg.lane.data_slot0;
      chip.req_data_en <= chip_job.cfg.lane.data_en;
      chip.req_start <= chip_setup.chip_start;
      chip.req_beats <= CHIP_BEATS_W'(WINDOW_BEATS);
      chip.req_pilot_lfsr <= chip_job.dyn.lfsr[chip_pilot_code];
      chip.req_data_lfsr <= chip_job.dyn.lfsr[chip_data_code];
      chip.req_capture <= chip_setup.capture;
      chip.req_pilot_sec_base <= chip_job.cfg.lane.sec[chip_pilot_code].base;
      chip.req_pilot_sec_len <= chip_job.cfg.lane.sec[chip_pilot_code].len;
      chip.req_pilot_sec_idx <= chip_setup.sec_start[chip_pilot_code];
      chip.req_data_sec_base <= chip_job.cfg.lane.sec[chip_data_code].base;
      chip.req_data_sec_len <= chip_job.cfg.lane.sec[chip_data_code].len;
      chip.req_data_sec_idx <= chip_setup.sec_start[chip_data_code];
      bank_pass[chip_bank] <= pass_constants(chip_job, chip_setup, chip_pass, chip_slot);
    end
  end

  // chip windows, one per bank
  logic       [   N_BANKS-1:0][  WINDOW_CHIPS-1:0] pilot_chips;
  logic       [   N_BANKS-1:0][  WINDOW_CHIPS-1:0] data_chips;
  logic       [   N_BANKS-1:0][SEC_NEIGHBOURS-1:0] sec_pilot;
  logic       [   N_BANKS-1:0][SEC_NEIGHBOURS-1:0] sec_data;
  logic                                            beat_bank;
  logic       [BEAT_CNT_W-1:0]                     beat_count;
  // verilator lint_off UNUSEDSIGNAL
  // beat handler fields
  lane_pass_t                                      beat_pass;
  // verilator lint_on UNUSEDSIGNAL

  assign beat_pass = bank_pass[beat_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_bank  <= 1'b0;
      beat_count <= '0;
    end else if (chip.beat_valid) begin
      beat_count <= chip.beat_last ? '0 : beat_count + 1'b1;
      if (chip.beat_last) begin
        beat_bank <= !beat_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chip.beat_valid) begin
      for (int b = 0; b < WINDOW_BEATS; b++) begin
        if (beat_count == BEAT_CNT_W'(b)) begin
          pilot_chips[beat_bank][b*CHIP_BEAT+:CHIP_BEAT] <= chip.beat_pilot;
          data_chips[beat_bank][b*CHIP_BEAT+:CHIP_BEAT]  <= chip.beat_data;
        end
      end
      if (beat_count == '0) begin
        sec_pilot[beat_bank] <= chip.sec_pilot;
        sec_data[beat_bank]  <= chip.sec_data;
      end
    end
  end

  // writeback LFSR states
  always_ff @(posedge clk) begin
    if (accept) begin
      slot_lfsr[accept_slot] <= job.job.dyn.lfsr;
    end
    if (chip.beat_valid && chip.beat_last) begin
      slot_lfsr[beat_pass.slot][{beat_pass.lobe, 1'b0}] <= chip.next_pilot_lfsr;
      if (beat_pass.data_en) begin
        slot_lfsr[beat_pass.slot][{beat_pass.lobe, 1'b1}] <= chip.next_data_lfsr;
      end else begin
        slot_lfsr[beat_pass.slot][{beat_pass.lobe, 1'b1}] <= '0;
      end
    end
  end

  // bank ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_held  <= '0;
      bank_ready <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (chip_load && chip_bank == 1'(b)) begin
          bank_held[b]  <= 1'b1;
          bank_ready[b] <= 1'b0;
        end else if (out_accept && out_bank == 1'(b)) begin
          bank_held[b]  <= 1'b0;
          bank_ready[b] <= 1'b0;
        end else if (chip.beat_valid && chip.beat_last && beat_bank == 1'(b)) begin
          bank_ready[b] <= 1'b1;
        end
      end
    end
  end

  // ring requests
  job_t ring_job;

  assign ring_job = slot_job[ring_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring.req_valid <= 1'b0;
      ring_slot <= 1'b0;
      ring_pass <= 1'b0;
      ring_word <= '0;
    end else begin
      if (ring_load) begin
        ring.req_valid <= 1'b1;
        ring_word <= ring_word + 1'b1;
        if (ring_word == '1) begin
          {ring_slot, ring_pass} <= next_pass(ring_slot, ring_pass, ring_job.cfg.lane.split);
        end
      end else if (ring.req_ready) begin
        ring.req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ring_load) begin
      ring.req_stream <= pass_stream(ring_job, ring_pass);
      ring.req_wpos   <= {ring_job.chunk, ring_word};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_reserved <= '0;
    end else begin
      ring_reserved <= ring_reserved + CREDIT_W'(ring_load) - CREDIT_W'(dp_pop);
    end
  end

  // ring word buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr <= '0;
      fifo_rd <= '0;
      fifo_count <= '0;
    end else begin
      if (ring.resp_valid) begin
        fifo_wr <= (fifo_wr == FIFO_PTR_W'(RING_CREDITS - 1)) ? '0 : fifo_wr + 1'b1;
      end
      if (dp_pop) begin
        fifo_rd <= (fifo_rd == FIFO_PTR_W'(RING_CREDITS - 1)) ? '0 : fifo_rd + 1'b1;
      end
      fifo_count <= fifo_count + CREDIT_W'(ring.resp_valid) - CREDIT_W'(dp_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ring.resp_valid) begin
      fifo_data[fifo_wr] <= ring.resp_data;
      fifo_overrun[fifo_wr] <= ring.resp_overrun;
    end
  end

  // datapath issue
  // a pass starts before its window is complete: a group issues once the beat that holds its
  // farthest chip is in, and a window that is not complete is always the one being delivered
  assign dp_reach = {1'b0, dp_group} + (GROUP_IDX_W + 1)'(GROUP_CHIP_REACH);
  assign dp_chips_in = bank_ready[dp_bank] ||
                       (beat_bank == dp_bank && beat_count > BEAT_CNT_W'(dp_reach >> CHIP_BEAT_LOG2));

  csample_t [SAMPLES_PER_CYCLE-1:0] issue_samples;
  logic     [      RING_WORD_W-1:0] head_word;

  assign head_word = fifo_data[fifo_rd];

  always_comb begin
    issue_samples = '0;
    for (int g = 0; g < GROUPS_PER_WORD; g++) begin
      if (dp_group[WORD_GROUP_W-1:0] == WORD_GROUP_W'(g)) begin
        issue_samples = head_word[g*SAMPLES_PER_CYCLE*CSAMPLE_W+:SAMPLES_PER_CYCLE*CSAMPLE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dp_slot  <= 1'b0;
      dp_pass  <= 1'b0;
      dp_bank  <= 1'b0;
      dp_group <= '0;
    end else if (dp_issue) begin
      dp_group <= dp_group + 1'b1;
      if (dp_group == GROUP_IDX_W'(GROUPS - 1)) begin
        {dp_slot, dp_pass} <= next_pass(dp_slot, dp_pass, slot_job[dp_slot].cfg.lane.split);
        dp_bank <= !dp_bank;
      end
    end
  end

  rb_lane_dp u_dp (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (dp_issue),
      .issue_bank   (dp_bank),
      .issue_group  (dp_group),
      .issue_samples(issue_samples),
      .issue_overrun(fifo_overrun[fifo_rd]),
      .stall        (dp_stall),
      .bank         ({bank_pass[1], bank_pass[0]}),
      .pilot_chips  (pilot_chips),
      .data_chips   (data_chips),
      .sec_pilot    (sec_pilot),
      .sec_data     (sec_data),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_bank     (out_bank),
      .out_result   (out_result)
  );

  // pass results
  // verilator lint_off UNUSEDSIGNAL
  // result handler fields
  lane_pass_t out_pass;
  // verilator lint_on UNUSEDSIGNAL

  assign out_pass = bank_pass[out_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_full <= 1'b0;
      result_slot <= 1'b0;
    end else begin
      if (finish) begin
        result_full <= 1'b0;
      end
      if (out_accept && out_pass.job_last) begin
        result_full <= 1'b1;
        result_slot <= out_pass.slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_accept) begin
      result[out_pass.lobe] <= out_result;
      if (!out_pass.lobe) begin
        result[1] <= '0;
      end
    end
  end

  // writeback and dump
  writeback_t   finish_wb;
  dump_t        finish_dump;
  logic         finish_boundary;
  job_t         finish_job;
  lane_setup_t  finish_setup;
  lfsr_states_t finish_lfsr;

  // the finished job's words are copied when its last pass ends, so the slot
  // select stays off the saturating sum path; the slot is held until its
  // writeback is taken, so the copy cannot go stale
  always_ff @(posedge clk) begin
    if (out_accept && out_pass.job_last) begin
      finish_job   <= slot_job[out_pass.slot];
      finish_setup <= slot_setup[out_pass.slot];
      finish_lfsr  <= slot_lfsr[out_pass.slot];
      // an alignment discards the partial integration here, off the saturating sum path
      if (slot_setup[out_pass.slot].aligned) finish_job.dyn.sums <= '0;
    end
  end

  rb_lane_finish u_finish (
      .job     (finish_job),
      .setup   (finish_setup),
      .lobe0   (result[0]),
      .lobe1   (result[1]),
      .lfsr    (finish_lfsr),
      .wb      (finish_wb),
      .dump    (finish_dump),
      .boundary(finish_boundary)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writeback.valid <= 1'b0;
      dump.valid <= 1'b0;
    end else begin
      if (writeback.valid && writeback.ready) begin
        writeback.valid <= 1'b0;
      end
      if (dump.valid && dump.ready) begin
        dump.valid <= 1'b0;
      end
      if (finish) begin
        writeback.valid <= 1'b1;
        dump.valid <= finish_boundary;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      writeback.wb <= finish_wb;
      writeback_slot <= result_slot;
      dump.dump <= finish_dump;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // helper fields only
  // stream a pass reads
  function automatic stream_t pass_stream(input job_t pass_job, input logic pass);
    if (pass_job.band == BAND_L1) begin
      return STREAM_L1;
    end else if (pass_job.e5_mode == E5_FULL_BAND) begin
      return STREAM_E5;
    end else if (pass_job.cfg.lane.split ? pass : pass_job.cfg.lane.sideband_sel) begin
      return STREAM_E5U;
    end
    return STREAM_E5L;
  endfunction

  // constants of one pass
  function automatic lane_pass_t pass_constants(input job_t pass_job, input lane_setup_t setup,
                                                input logic pass, input logic slot);
    lane_pass_t constants;
    logic [RATE_W-1:0] phi_rate;
    logic [RATE_W-1:0] code_rate;
    logic [TAP_OFF_W:0] tap_off[N_PILOT_TAPS];

    phi_rate = pass ? setup.phi_rate_hi : setup.phi_rate_lo;
    code_rate = pass_job.ctl.code_rate;
    constants.phi0 = pass ? setup.phi0_hi : setup.phi0_lo;
    constants.phi_step[0] = phi_rate;
    constants.phi_step[1] = {phi_rate[RATE_W-2:0], 1'b0};
    constants.phi_step[2] = pass ? setup.phi_rate3_hi : setup.phi_rate3_lo;
    constants.phi_step[3] = {phi_rate[RATE_W-SAMPLE_IDX_W-1:0], SAMPLE_IDX_W'(0)};
    constants.frac0 = pass_job.dyn.nco.code_frac;
    constants.code_step[0] = code_rate;
    constants.code_step[1] = {code_rate[RATE_W-2:0], 1'b0};
    constants.code_step[2] = setup.rate3;
    constants.code_step[3] = {code_rate[RATE_W-SAMPLE_IDX_W-1:0], SAMPLE_IDX_W'(0)};
    constants.code_step4_hi = code_rate[RATE_W-1-:SAMPLE_IDX_W];

    // tap offsets, two-chip bias
    tap_off[TAP_VE] = (TAP_OFF_W + 1)'(TAP_OFF_MAX) + {1'b0, pass_job.cfg.lane.vel_off};
    tap_off[TAP_E] = (TAP_OFF_W + 1)'(TAP_OFF_MAX) + {1'b0, pass_job.cfg.lane.el_off};
    tap_off[TAP_P] = (TAP_OFF_W + 1)'(TAP_OFF_MAX);
    tap_off[TAP_L] = (TAP_OFF_W + 1)'(TAP_OFF_MAX) - {1'b0, pass_job.cfg.lane.el_off};
    tap_off[TAP_VL] = (TAP_OFF_W + 1)'(TAP_OFF_MAX) - {1'b0, pass_job.cfg.lane.vel_off};
    for (int t = 0; t < N_PILOT_TAPS; t++) begin
      constants.off_lo[t] = tap_off[t][OFF_LO_W-1:0];
      constants.off_hi[t] = tap_off[t][TAP_OFF_W:OFF_LO_W];
    end

    constants.wrap_limit = setup.wrap_limit;
    constants.early_limit = setup.early_limit;
    constants.boundary = setup.boundary;
    constants.data_en = pass_job.cfg.lane.data_en;
    constants.sym_per_chip = pass_job.cfg.lane.sym_per_chip;
    constants.lobe = pass;
    constants.slot = slot;
    constants.job_last = (pass == pass_job.cfg.lane.split);
    return constants;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endmodule
