// verilator lint_off UNUSEDSIGNAL
// the harness answers the lane's requests without looking at their contents
module rb_lane_progress_formal
  import rb_pkg::*;
(
    input logic clk,

    // free stimulus: the job and the readiness of every server around the lane
    input job_t job_in,
    input logic ring_go,
    input logic resp_go,
    input logic chip_go,
    input logic beat_go,
    input logic wb_go,
    input logic dump_go
);

  localparam int unsigned Stall = 2;
  localparam int unsigned Bound = 120;
  localparam int unsigned AcceptBound = 8;
  localparam int unsigned AgeW = 10;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  rb_job_if job ();
  rb_writeback_if writeback ();
  rb_dump_if dump ();
  rb_ring_rd_if ring ();
  rb_chip_if chip ();

  rb_lane dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .job      (job),
      .writeback(writeback),
      .dump     (dump),
      .ring     (ring),
      .chip     (chip)
  );

  // one job, offered from reset and held until taken
  logic taken_q;
  job_t job_q;

  assign job.valid = rst_n && !taken_q;
  assign job.job   = job_in;

  always_ff @(posedge clk) begin
    if (!rst_n) taken_q <= 1'b0;
    else if (job.valid && job.ready) taken_q <= 1'b1;
  end

  logic stalled_q;

  always_ff @(posedge clk) begin
    job_q <= job_in;
    stalled_q <= rst_n && job.valid && !job.ready;
  end

  always_comb if (stalled_q) assume (job_in == job_q);

  // ring: requests taken and answered in order, each wait at most Stall cycles
  logic [2:0] ring_pending_q;
  logic [1:0] ring_wait_q;
  logic [1:0] resp_wait_q;

  assign ring.req_ready = ring_go;
  assign ring.resp_valid = ring_pending_q != '0 && resp_go;
  assign ring.resp_data = '0;
  assign ring.resp_overrun = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_pending_q <= '0;
      ring_wait_q <= '0;
      resp_wait_q <= '0;
    end else begin
      ring_pending_q <= ring_pending_q + 3'(ring.req_valid && ring.req_ready) - 3'(ring.resp_valid);
      ring_wait_q <= ring.req_valid && !ring.req_ready ? ring_wait_q + 2'd1 : '0;
      resp_wait_q <= ring_pending_q != '0 && !resp_go ? resp_wait_q + 2'd1 : '0;
    end
  end

  // code unit: windows of req_beats beats in request order, each wait at most Stall cycles
  logic [1:0] chip_pending_q;
  logic [3:0] beat_q;
  logic [1:0] chip_wait_q;
  logic [1:0] beat_wait_q;

  assign chip.req_ready = chip_go;
  assign chip.beat_valid = chip_pending_q != '0 && beat_go;
  assign chip.beat_last = beat_q == 4'(rb_lane_pkg::WINDOW_BEATS - 1);
  assign chip.beat_pilot = '0;
  assign chip.beat_data = '0;
  assign chip.sec_pilot = '0;
  assign chip.sec_data = '0;
  assign chip.next_pilot_lfsr = '0;
  assign chip.next_data_lfsr = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chip_pending_q <= '0;
      beat_q <= '0;
      chip_wait_q <= '0;
      beat_wait_q <= '0;
    end else begin
      chip_pending_q <= chip_pending_q + 2'(chip.req_valid && chip.req_ready) -
          2'(chip.beat_valid && chip.beat_last);
      if (chip.beat_valid) beat_q <= chip.beat_last ? '0 : beat_q + 4'd1;
      chip_wait_q <= chip.req_valid && !chip.req_ready ? chip_wait_q + 2'd1 : '0;
      beat_wait_q <= chip_pending_q != '0 && !beat_go ? beat_wait_q + 2'd1 : '0;
    end
  end

  // writeback and dump taken within Stall cycles
  logic [1:0] wb_wait_q;
  logic [1:0] dump_wait_q;

  assign writeback.ready = wb_go;
  assign dump.ready = dump_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_wait_q   <= '0;
      dump_wait_q <= '0;
    end else begin
      wb_wait_q   <= writeback.valid && !wb_go ? wb_wait_q + 2'd1 : '0;
      dump_wait_q <= dump.valid && !dump_go ? dump_wait_q + 2'd1 : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (ring_wait_q < 2'(Stall) || ring_go);
      assume (resp_wait_q < 2'(Stall) || resp_go);
      assume (chip_wait_q < 2'(Stall) || chip_go);
      assume (beat_wait_q < 2'(Stall) || beat_go);
      assume (wb_wait_q < 2'(Stall) || wb_go);
      assume (dump_wait_q < 2'(Stall) || dump_go);
    end
  end

`ifdef FULL_PASS
  // full passes: within the first word of a pass the next group issues within GapBound cycles of
  // the last, and from the second word on one group issues in every cycle
  localparam int unsigned GapBound = 5;
  localparam int unsigned StepW = 4;
  localparam int unsigned CountW = 7;
  localparam int unsigned RingCredits = 4;

  logic             mid_pass;
  logic [StepW-1:0] gap_q;

  assign mid_pass = dut.dp_group != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || dut.dp_issue || !mid_pass) gap_q <= '0;
    else if (gap_q != '1) gap_q <= gap_q + StepW'(1);
  end

  always_comb begin
    if (rst_n) begin
      assert (gap_q < StepW'(GapBound));
      if (mid_pass && dut.dp_group[7:3] != '0) assert (dut.dp_issue);
    end
  end

  // a group past the first word of a pass issues
  always_ff @(posedge clk) begin
    if (rst_n) cover (mid_pass && dut.dp_group[7:3] != '0 && dut.dp_issue);
  end

  // the lane's bookkeeping, proved as further invariants so that the steps above are inductive:
  // counts of ring words, code windows and pass results since the job, and the pointers, owed
  // passes and banks that follow from them
  logic              split_q;
  logic              set_up_q;
  logic [CountW-1:0] loads_q;
  logic [CountW-1:0] pops_q;
  logic [       1:0] chips_q;
  logic [       1:0] windows_q;
  logic [       1:0] outs_q;
  logic [       1:0] passes;
  logic [       1:0] done_passes;
  logic [       3:0] in_flight;
  logic [       2:0] windows_owed;
  logic              tail_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_q <= 1'b0;
      set_up_q <= 1'b0;
      loads_q <= '0;
      pops_q <= '0;
      chips_q <= '0;
      windows_q <= '0;
      outs_q <= '0;
    end else begin
      if (job.valid && job.ready) split_q <= job.job.cfg.lane.split;
      if (dut.setup_done) set_up_q <= 1'b1;
      if (dut.ring_load) loads_q <= loads_q + CountW'(1);
      if (dut.dp_pop) pops_q <= pops_q + CountW'(1);
      if (dut.chip_load) chips_q <= chips_q + 2'd1;
      if (chip.beat_valid && chip.beat_last) windows_q <= windows_q + 2'd1;
      if (dut.out_accept) outs_q <= outs_q + 2'd1;
    end
  end

  // slot and pass after a number of words of the job in slot 0, the next slot after its last
  function automatic logic [1:0] pass_at(input logic [CountW-1:0] words, input logic split);
    if (words < CountW'(32)) return 2'b00;
    if (split && words < CountW'(64)) return 2'b01;
    return 2'b10;
  endfunction

  // passes still owed after a number of words, by slot and pass
  function automatic logic [3:0] owed(input logic [CountW-1:0] words, input logic split,
                                      input logic set_up);
    logic [3:0] bits;
    bits = '0;
    bits[0] = set_up && words < CountW'(32);
    bits[1] = set_up && split && words < CountW'(64);
    return bits;
  endfunction

  assign passes = split_q ? 2'd2 : 2'd1;
  assign done_passes = 2'(pops_q >> 5);
  assign in_flight = 4'(dut.fifo_count) + 4'(ring_pending_q) + 4'(dut.ring.req_valid);
  assign windows_owed = 3'(windows_q) + 3'(chip_pending_q) + 3'(chip.req_valid);
  assign tail_held = dut.out_valid || |(dut.u_dp.stage_valid & dut.u_dp.stage_last);

  always_comb begin
    if (rst_n) begin
      // job and set-up
      assert (taken_q == dut.accept_slot);
      assert (!dut.setup_slot);
      assert (!taken_q || dut.slot_job[0].cfg.lane.split == split_q);
      assert (taken_q || !(dut.setup_start || dut.setup_busy || dut.setup_done || set_up_q));
      assert (!set_up_q || !(dut.setup_start || dut.setup_busy || dut.setup_done));
      assert (!dut.setup_done || !dut.setup_busy);

      // ring words
      assert (set_up_q || loads_q == '0);
      assert (loads_q - pops_q <= CountW'(RingCredits));
      assert (dut.ring_reserved == 3'(loads_q - pops_q));
      assert (in_flight == 4'(dut.ring_reserved));
      assert (dut.ring_word == loads_q[4:0]);
      assert ({dut.ring_slot, dut.ring_pass} == pass_at(loads_q, split_q));
      assert (dut.need_ring == owed(loads_q, split_q, set_up_q));

      // datapath pointer
      assert (pops_q <= CountW'(32) * CountW'(passes));
      assert (dut.dp_group[7:3] == pops_q[4:0]);
      assert ({dut.dp_slot, dut.dp_pass} == pass_at(pops_q, split_q));
      assert (dut.need_dp == owed(pops_q, split_q, set_up_q));
      assert (dut.dp_bank == pops_q[5]);

      // code windows and banks
      assert (set_up_q || chips_q == '0);
      assert (!set_up_q || chips_q <= passes);
      assert ({dut.chip_slot, dut.chip_pass} == pass_at({chips_q, 5'd0}, split_q));
      assert (dut.need_chip == owed({chips_q, 5'd0}, split_q, set_up_q));
      assert (dut.chip_bank == chips_q[0]);
      assert (3'(chips_q) == windows_owed);
      assert (dut.beat_bank == windows_q[0]);
      assert (dut.beat_count == 4'(beat_q));
      assert (chip_pending_q != '0 || beat_q == '0);
      assert (dut.bank_held[0] == (chips_q >= 2'd1 && outs_q < 2'd1));
      assert (dut.bank_held[1] == (chips_q >= 2'd2 && outs_q < 2'd2));
      assert (dut.bank_ready[0] == (windows_q >= 2'd1 && outs_q < 2'd1));
      assert (dut.bank_ready[1] == (windows_q >= 2'd2 && outs_q < 2'd2));
      assert (chips_q < 2'd1 || (dut.bank_pass[0].job_last == !split_q && !dut.bank_pass[0].slot));
      assert (chips_q < 2'd2 || (dut.bank_pass[1].job_last && !dut.bank_pass[1].slot));

      // pass results: at most one finished pass has its last group in the pipeline
      assert (outs_q <= done_passes);
      assert (done_passes <= outs_q + 2'd1);
      assert (done_passes <= windows_q);
      assert (done_passes == outs_q || tail_held);
      assert (!dut.result_full || outs_q == passes);
      assert (!dut.out_valid || (outs_q + 2'd1 == done_passes && dut.out_bank == outs_q[0]));
      for (int stage = 1; stage <= 7; stage++) begin
        if (dut.u_dp.stage_valid[stage] && dut.u_dp.stage_last[stage]) begin
          assert (!dut.out_valid && outs_q + 2'd1 == done_passes);
          assert (dut.u_dp.stage_bank[stage] == outs_q[0]);
        end
      end

      // the pass in progress, on a complete window or on the one being delivered, whose beats
      // stay ahead of the groups because each follows the last within Stall + 1 cycles
      assert (beat_wait_q <= 2'(Stall));
      assert (beat_q < 4'(rb_lane_pkg::WINDOW_BEATS));
      if (mid_pass) begin
        assert (done_passes <= windows_q);
        assert (dut.bank_held[dut.dp_bank]);
        if (done_passes == windows_q) begin
          assert (chip_pending_q != '0 && beat_q != '0);
          assert (dut.beat_bank == dut.dp_bank && !dut.bank_ready[dut.dp_bank]);
          assert (32'(dut.dp_group) <= (Stall + 1) * (32'(beat_q) - 1) + 32'(beat_wait_q));
        end else begin
          assert (dut.bank_ready[dut.dp_bank]);
        end
        assert (!dut.result_full);
        assert (!dut.out_valid || dut.out_bank != dut.dp_bank);
        for (int stage = 1; stage <= 7; stage++) begin
          if (dut.u_dp.stage_valid[stage] && dut.u_dp.stage_last[stage]) begin
            assert (dut.u_dp.stage_bank[stage] != dut.dp_bank);
          end
        end
      end
    end
  end
`else
  // the chunk cut to 16 groups at the lane's counters: groups 0 to 7 read word 0 and groups
  // 248 to 255 word 31, each pass's other groups and words are left out
  logic [rb_lane_pkg::GROUP_IDX_W-1:0] group_q;
  logic [WORD_SAMPLES_LOG2-1:0] word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q <= '0;
      word_q  <= '0;
    end else begin
      if (dut.dp_issue) group_q <= group_q == 8'd7 ? 8'd248 : group_q + 8'd1;
      if (dut.ring_load) word_q <= word_q == '0 ? '1 : '0;
    end
  end

  always_comb begin
    assume (dut.dp_group == group_q);
    assume (dut.ring_word == word_q);
  end

  // progress: the job offered from reset is taken within AcceptBound cycles, and offered back
  // within Bound cycles of its acceptance
  logic [AgeW-1:0] age_q;
  logic [AgeW-1:0] wait_q;
  logic running_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
      wait_q <= '0;
      running_q <= 1'b0;
    end else begin
      wait_q <= wait_q + AgeW'(1);
      if (job.valid && job.ready) running_q <= 1'b1;
      else if (writeback.valid) running_q <= 1'b0;
      age_q <= running_q ? age_q + AgeW'(1) : '0;
    end
  end

  always_comb begin
    if (rst_n && running_q) assert (age_q < AgeW'(Bound));
    if (rst_n && !taken_q) assert (wait_q < AgeW'(AcceptBound));
  end
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL
