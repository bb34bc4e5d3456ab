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

endmodule
// verilator lint_on UNUSEDSIGNAL
