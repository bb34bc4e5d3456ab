// verilator lint_off UNUSEDSIGNAL
// the harness reads only the job fields that it tracks
module rb_dec_queue_formal
  import rb_pkg::*;
  import rb_dec_pkg::*;
(
    input logic       clk,
    input logic       enq_valid,
    input logic       enq_stream,
    input logic [1:0] enq_start,
    input logic       enq_stale,
    input logic [2:0] flush_valid,
    input logic [2:0] flush_stream,
    input logic       write_valid,
    input logic       write_stream,
    input logic [1:0] write_addr,
    input logic       hold,
    input logic       job_ready,
    input logic       job_copied,
    input logic [7:0] tag
);

  localparam int unsigned Jobs = 4;
  localparam int unsigned CountW = 3;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // the tracked job's place, chosen freely in the reset cycle and then held
  logic [7:0] tag_q = '0;
  always_ff @(posedge clk) if (!rst_n) tag_q <= tag;

  logic [7:0] seq_in_q = '0;
  logic [7:0] seq_out_q = '0;
  logic in_copy_q = 1'b0;

  dec_job_t enq_job;
  dec_job_t job;
  logic job_valid;
  logic job_abort;
  logic ev_full;
  logic ev_overwrite;
  logic ev_flushed;
  logic [2:0][DEC_STREAM_W-1:0] flush_streams;

  // every job carries its place in the arrival order
  always_comb begin
    enq_job = '0;
    enq_job.stream = DEC_STREAM_W'(enq_stream);
    enq_job.start = DEC_SYM_ADDR_W'(enq_start);
    enq_job.frame = DEC_FRAME_NUM_W'(seq_in_q);
    for (int port = 0; port < 3; port++) flush_streams[port] = DEC_STREAM_W'(flush_stream[port]);
  end

  rb_dec_queue #(
      .JOBS       (Jobs),
      .FLUSH_PORTS(3)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .enq_valid   (enq_valid),
      .enq_job     (enq_job),
      .enq_stale   (enq_stale),
      .flush_valid (flush_valid),
      .flush_stream(flush_streams),
      .write_valid (write_valid),
      .write_stream(DEC_STREAM_W'(write_stream)),
      .write_addr  (DEC_SYM_ADDR_W'(write_addr)),
      .hold        (hold),
      .job_valid   (job_valid),
      .job_ready   (job_ready),
      .job         (job),
      .job_abort   (job_abort),
      .job_copied  (job_copied),
      .ev_full     (ev_full),
      .ev_overwrite(ev_overwrite),
      .ev_flushed  (ev_flushed)
  );

  // the job unit ends only a copy that it has
  logic take;
  logic accept;
  assign take   = job_valid && job_ready;
  assign accept = enq_valid && !ev_full;

  always_comb if (rst_n) assume (!job_copied || in_copy_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_copy_q <= 1'b0;
      seq_in_q  <= '0;
      seq_out_q <= '0;
    end else begin
      if (take) in_copy_q <= 1'b1;
      else if (job_copied || job_abort) in_copy_q <= 1'b0;
      if (accept) seq_in_q <= seq_in_q + 8'd1;
      if (dut.pop) seq_out_q <= seq_out_q + 8'd1;
    end
  end

  // order: the job offered is the oldest one still held, and nothing held is lost
  always_comb begin
    if (rst_n) begin
      assert (CountW'(seq_in_q - seq_out_q) == dut.count_q);
      if (take) assert (job.frame == DEC_FRAME_NUM_W'(seq_out_q));
      if (enq_valid) assert (ev_full == (dut.count_q == CountW'(Jobs)));
      if (job_valid) assert (!in_copy_q);
    end
  end

  // one tracked job, named by its place in the arrival order
  logic tracked_in_q = 1'b0;
  logic tracked_copy_q = 1'b0;
  logic tracked_flushed_q = 1'b0;
  logic tracked_killed_q = 1'b0;
  logic tracked_stream_q = 1'b0;
  logic [1:0] tracked_start_q = '0;
  logic tracked_flush_now;
  logic tracked_write_now;
  logic tracked_live;

  always_comb begin
    tracked_flush_now = 1'b0;
    for (int port = 0; port < 3; port++) begin
      tracked_flush_now |= flush_valid[port] && flush_stream[port] == tracked_stream_q;
    end
  end

  assign tracked_write_now = write_valid && write_stream == tracked_stream_q &&
      write_addr == tracked_start_q;
  assign tracked_live = !tracked_flushed_q && !tracked_killed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_in_q   <= 1'b0;
      tracked_copy_q <= 1'b0;
    end else begin
      if (accept && seq_in_q == tag_q) begin
        tracked_in_q <= 1'b1;
        tracked_stream_q <= enq_stream;
        tracked_start_q <= enq_start;
        tracked_killed_q <= 1'b0;
        tracked_flushed_q <= enq_stale ||
            (|(flush_valid & {flush_stream[2] == enq_stream, flush_stream[1] == enq_stream,
                              flush_stream[0] == enq_stream}));
      end
      if (tracked_in_q) begin
        if (tracked_live && tracked_write_now) tracked_killed_q <= 1'b1;
        else if (tracked_live && tracked_flush_now) tracked_flushed_q <= 1'b1;
      end
      if (tracked_in_q && dut.pop && seq_out_q == tag_q) begin
        tracked_in_q   <= 1'b0;
        tracked_copy_q <= take;
      end
      if (tracked_copy_q && (job_copied || job_abort)) tracked_copy_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n && tracked_in_q) begin
      // a live job that a write reaches is dropped and counted
      if (tracked_live && tracked_write_now) assert (ev_overwrite);

      // it leaves once: taken with its own fields, or dropped for the reason that it has
      if (dut.pop && seq_out_q == tag_q) begin
        if (take) begin
          assert (tracked_live);
          assert (job.stream == DEC_STREAM_W'(tracked_stream_q));
          assert (job.start == DEC_SYM_ADDR_W'(tracked_start_q));
        end else if (dut.drop_stale) begin
          assert (ev_flushed && tracked_flushed_q && !tracked_killed_q);
        end else begin
          assert (tracked_killed_q);
        end
      end
    end

    // in its copy, a flush or a write on its first address abandons it
    if (rst_n && tracked_copy_q && !job_copied) begin
      if (tracked_write_now)
        assert (job_abort && ev_overwrite);
        else if (tracked_flush_now) assert (job_abort && ev_flushed);
      if (job_abort) assert (tracked_write_now || tracked_flush_now);
    end
  end

  // the tracked job can be taken behind a full queue, and dropped both ways
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (take && seq_out_q == tag_q && tag_q == 8'd5);
      cover (dut.pop && dut.drop_stale && seq_out_q == tag_q);
      cover (dut.pop && !take && !dut.drop_stale && seq_out_q == tag_q);
      cover (ev_full && tag_q == 8'd0 && tracked_copy_q);
    end
  end

endmodule
