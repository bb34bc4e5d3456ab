// verilator lint_off UNUSEDSIGNAL
// the monitor reads whole structures and uses a few fields of each
module tb_load_monitor #(
    parameter int unsigned Lanes = 8
) (
    input logic clk,
    input logic rst_n
);
  import rb_pkg::*;

  longint unsigned cycle = 0;
  longint unsigned job_cycle[Lanes];
  longint unsigned boundary_job[int unsigned];
  longint unsigned next_chunk[int unsigned];

  longint unsigned worst_latency = 0;
  int unsigned worst_latency_channel = 0;
  int unsigned answered = 0;
  int unsigned jobs = 0;
  int unsigned reads = 0;
  int unsigned skipped_chunks = 0;
  int unsigned repeated_chunks = 0;
  int unsigned job_queued[Lanes];
  int unsigned job_idle[Lanes];
  real least_slack = 1.0;
  stream_t least_slack_stream = STREAM_L1;

  always @(posedge clk) cycle <= cycle + 1;

  // a run restarts a channel's chunk sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      next_chunk.delete();
      boundary_job.delete();
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    job_t job;
    dump_t dump;
    stream_t stream;
    logic [WPOS_W-1:0] wpos;
    logic [SCOUNT_W-1:0] written;

    assign job = tb_top.dut.g_lane[lane].u_lane.job.job;
    assign dump = tb_top.dut.g_lane[lane].u_lane.dump.dump;
    assign stream = tb_top.dut.g_lane[lane].u_lane.ring.req_stream;
    assign wpos = tb_top.dut.g_lane[lane].u_lane.ring.req_wpos;
    assign written = tb_top.dut.u_ring.status.written[stream];

    // spans of the lane's jobs, from its job checker
    always @(posedge clk) begin
      job_queued[lane] = tb_top.dut.g_lane[lane].u_lane.u_lane_job_chk.longest_queued;
      job_idle[lane]   = tb_top.dut.g_lane[lane].u_lane.u_lane_job_chk.longest_idle;
    end

    // every job takes the chunk after the channel's last one
    always @(posedge clk) begin
      if (rst_n && tb_top.dut.g_lane[lane].u_lane.job.valid &&
          tb_top.dut.g_lane[lane].u_lane.job.ready) begin
        job_cycle[lane] <= cycle;
        jobs++;
        if (!job.first && next_chunk.exists(int'(job.ch))) begin
          if (64'(job.chunk) > next_chunk[int'(job.ch)]) skipped_chunks++;
          if (64'(job.chunk) < next_chunk[int'(job.ch)]) repeated_chunks++;
        end
        next_chunk[int'(job.ch)] = 64'(job.chunk) + 1;
      end
    end

    // the boundary was passed during the lane's current job
    always @(posedge clk) begin
      if (rst_n && tb_top.dut.g_lane[lane].u_lane.dump.valid &&
          tb_top.dut.g_lane[lane].u_lane.dump.ready)
        boundary_job[int'(dump.ch)] = job_cycle[lane];
    end

    // slack: the part of the stream's ring not yet overwritten past the word read
    always @(posedge clk) begin
      real depth;
      real slack;
      if (rst_n && tb_top.dut.g_lane[lane].u_lane.ring.req_valid &&
          tb_top.dut.g_lane[lane].u_lane.ring.req_ready) begin
        depth = (stream == STREAM_E5L || stream == STREAM_E5U) ? 8192.0 : 16384.0;
        slack = 1.0 - (real'(written) - 32.0 * real'(wpos)) / depth;
        reads++;
        if (slack < least_slack) begin
          least_slack = slack;
          least_slack_stream = stream;
        end
      end
    end
  end

  // boundary to applied update, counted from the start of the job that passed the boundary
  always @(posedge clk) begin
    nco_update_t update;
    longint unsigned latency;
    update = tb_top.dut.u_sched.nco_update.update;
    if (rst_n && tb_top.dut.u_sched.nco_update.valid && tb_top.dut.u_sched.nco_update.ready &&
        boundary_job.exists(
            int'(update.ch)
        )) begin
      latency = cycle - boundary_job[int'(update.ch)];
      boundary_job.delete(int'(update.ch));
      answered++;
      if (latency > worst_latency) begin
        worst_latency = latency;
        worst_latency_channel = int'(update.ch);
      end
    end
  end

  function automatic int unsigned check(input int unsigned slack_percent,
                                        input int unsigned latency_limit);
    int unsigned problems = 0;
    $display("load: %0d jobs, %0d ring reads, %0d updates answering dumps", jobs, reads, answered);
    $display("load: least ring slack %0.1f%% (stream %0d), limit above %0d%%", 100.0 * least_slack,
             least_slack_stream, slack_percent);
    $display("load: worst boundary to applied update %0d cycles (%0.2f us, channel %0d), limit %0d",
             worst_latency, real'(worst_latency) / 409.2, worst_latency_channel, latency_limit);
    $display("load: %0d chunks skipped, %0d repeated", skipped_chunks, repeated_chunks);
    if (jobs == 0 || reads == 0 || answered == 0) problems++;
    if (100.0 * least_slack <= real'(slack_percent)) problems++;
    if (worst_latency > 64'(latency_limit)) problems++;
    if (skipped_chunks != 0 || repeated_chunks != 0) problems++;
    return problems;
  endfunction

  // every job's span, also that of a job taken by an idle lane, which the checker reports only
  function automatic int unsigned job_check(input int unsigned limit);
    int unsigned longest = 0;
    int unsigned longest_lane = 0;
    bit idle = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (job_queued[lane] > longest) begin
        longest = job_queued[lane];
        longest_lane = lane;
        idle = 1'b0;
      end
      if (job_idle[lane] > longest) begin
        longest = job_idle[lane];
        longest_lane = lane;
        idle = 1'b1;
      end
    end
    $display("load: longest lane job span %0d cycles (lane %0d, a job taken by %s lane), limit %0d",
             longest, longest_lane, idle ? "an idle" : "a busy", limit);
    return longest > limit || longest == 0;
  endfunction

endmodule
// verilator lint_on UNUSEDSIGNAL
