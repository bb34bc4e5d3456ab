module tb_dec_vit;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_dec_pkg::*;

  localparam int BufWords = DEC_BUF_SYMBOLS / 8;
  localparam int MaxSymbols = 2 * VIT_STEPS_MAX;
  // cycles a job may take beyond one forward and one traceback cycle per step
  localparam int JobOverhead = 32;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  logic                                       buf_rd_en;
  logic           [       DEC_BUF_ADDR_W-4:0] buf_rd_addr;
  logic           [                     31:0] buf_rd_data = '0;
  logic                                       bit_valid;
  logic           [      DEC_PART_BITS_W-1:0] bit_addr;
  logic                                       bit_value;
  logic                                       start_valid = 1'b0;
  logic                                       start_ready;
  logic                                       start_continuous = 1'b0;
  logic                                       start_zero = 1'b0;
  dec_code_ctrl_t                             start_code = '0;
  logic           [           VIT_STEP_W-1:0] start_steps = '0;
  logic           [           VIT_STEP_W-1:0] start_bits = '0;
  logic           [       DEC_BUF_ADDR_W-1:0] start_base = '0;
  logic           [VIT_STATES*VIT_SAVE_W-1:0] start_metrics = '0;
  logic                                       done_valid;
  logic           [           VIT_COST_W-1:0] done_cost;
  logic           [VIT_STATES*VIT_SAVE_W-1:0] done_metrics;

  rb_dec_vit u_vit (
      .clk             (clk),
      .rst_n           (rst_n),
      .buf_rd_en       (buf_rd_en),
      .buf_rd_addr     (buf_rd_addr),
      .buf_rd_data     (buf_rd_data),
      .bit_valid       (bit_valid),
      .bit_addr        (bit_addr),
      .bit_value       (bit_value),
      .start_valid     (start_valid),
      .start_ready     (start_ready),
      .start_continuous(start_continuous),
      .start_zero      (start_zero),
      .start_code      (start_code),
      .start_steps     (start_steps),
      .start_bits      (start_bits),
      .start_base      (start_base),
      .start_metrics   (start_metrics),
      .done_valid      (done_valid),
      .done_cost       (done_cost),
      .done_metrics    (done_metrics)
  );

  // job buffer, read data the cycle after a read and noise otherwise
  logic [31:0] buffer[BufWords];

  always @(posedge clk) begin
    if (buf_rd_en) buf_rd_data <= buffer[buf_rd_addr];
    else buf_rd_data <= $urandom();
  end

  // the job under test
  int job_continuous;
  int job_zero;
  int job_g0;
  int job_g1;
  int job_inv0;
  int job_inv1;
  int job_steps;
  int job_bits;
  int job_base;
  int job_cost;
  int job_symbols[MaxSymbols];
  int job_metrics_in[VIT_STATES];
  int job_metrics_out[VIT_STATES];
  int job_expected[VIT_STEPS_MAX];

  int errors = 0;
  int jobs_run = 0;
  int resets = 0;
  int idle_max = 4;
  int reset_percent = 0;
  int longest_overhead = 0;

  // bit port
  logic bit_seen[VIT_STEPS_MAX];
  logic bit_got[VIT_STEPS_MAX];
  int bit_count = 0;
  int done_count = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0d: job %0d: %s", cycle, jobs_run, message);
  endtask

  always @(posedge clk) begin
    if (rst_n && bit_valid) begin
      if (int'(bit_addr) >= job_bits) begin
        fail($sformatf("bit address %0d of %0d bits", bit_addr, job_bits));
      end else if (bit_seen[bit_addr]) begin
        fail($sformatf("bit %0d given twice", bit_addr));
      end else begin
        bit_seen[bit_addr] = 1'b1;
        bit_got[bit_addr]  = bit_value;
        bit_count++;
      end
    end
    if (rst_n && done_valid) done_count++;
  end

  // case files
  int fd;
  int job_count;

  function automatic int read_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "case file ends early");
    return value;
  endfunction

  task automatic read_job();
    string tag;
    if ($fscanf(fd, "%s", tag) != 1 || tag != "job") $fatal(1, "bad job line %0d", jobs_run);
    job_continuous = read_int();
    job_zero = read_int();
    job_g0 = read_int();
    job_g1 = read_int();
    job_inv0 = read_int();
    job_inv1 = read_int();
    job_steps = read_int();
    job_bits = read_int();
    job_base = read_int();
    job_cost = read_int();
    for (int index = 0; index < 2 * job_steps; index++) job_symbols[index] = read_int();
    for (int n = 0; n < VIT_STATES; n++) job_metrics_in[n] = read_int();
    for (int n = 0; n < VIT_STATES; n++) job_metrics_out[n] = read_int();
    for (int index = 0; index < job_bits; index++) job_expected[index] = read_int();
  endtask

  // buffer contents: the job's symbols from its base, nonzero noise elsewhere
  task automatic fill_buffer();
    for (int word = 0; word < BufWords; word++) begin
      for (int symbol = 0; symbol < 8; symbol++) begin
        int value = $urandom_range(14) - 7;
        if (value == 0) value = 7;
        buffer[word][4*symbol+:4] = 4'(value);
      end
    end
    for (int index = 0; index < 2 * job_steps; index++) begin
      int address = (job_base + index) % DEC_BUF_SYMBOLS;
      buffer[address/8][4*(address%8)+:4] = 4'(job_symbols[index]);
    end
  endtask

  task automatic clear_bits();
    for (int index = 0; index < VIT_STEPS_MAX; index++) begin
      bit_seen[index] = 1'b0;
      bit_got[index]  = 1'b0;
    end
    bit_count  = 0;
    done_count = 0;
  endtask

  task automatic present_job();
    start_valid <= 1'b1;
    start_continuous <= job_continuous != 0;
    start_zero <= job_zero != 0;
    start_code <= '0;
    start_code.code_type <= CODE_CONV;
    start_code.g0 <= VIT_K'(job_g0);
    start_code.g1 <= VIT_K'(job_g1);
    start_code.inv0 <= job_inv0 != 0;
    start_code.inv1 <= job_inv1 != 0;
    start_steps <= VIT_STEP_W'(job_steps);
    start_bits <= VIT_STEP_W'(job_bits);
    start_base <= DEC_BUF_ADDR_W'(job_base);
    for (int n = 0; n < VIT_STATES; n++) begin
      start_metrics[n*VIT_SAVE_W+:VIT_SAVE_W] <= VIT_SAVE_W'(job_metrics_in[n]);
    end
  endtask

  task automatic withdraw_job();
    start_valid <= 1'b0;
    start_steps <= 'x;
    start_bits <= 'x;
    start_base <= 'x;
    start_metrics <= 'x;
  endtask

  // one attempt at the job, 0 when a reset cut it short
  task automatic attempt_job(input int reset_at, input bit at_once, output int finished);
    longint started;
    int overhead;
    clear_bits();
    present_job();
    @(posedge clk);
    if (at_once && !start_ready) fail("not ready in the first cycle after reset");
    while (!start_ready) @(posedge clk);
    started = cycle;
    withdraw_job();
    finished = 0;
    forever begin
      @(posedge clk);
      if (reset_at >= 0 && cycle - started >= reset_at) begin
        rst_n <= 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        rst_n <= 1'b1;
        resets++;
        return;
      end
      if (done_valid) break;
    end
    finished = 1;
    overhead = int'(cycle - started) - 2 * job_steps;
    if (overhead > longest_overhead) longest_overhead = overhead;
    if (overhead > JobOverhead)
      fail($sformatf("%0d steps took %0d cycles", job_steps, cycle - started));
  endtask

  task automatic check_job();
    if (bit_count != job_bits) fail($sformatf("%0d of %0d bits given", bit_count, job_bits));
    for (int index = 0; index < job_bits; index++) begin
      if (bit_seen[index] && int'(bit_got[index]) != job_expected[index]) begin
        fail($sformatf("bit %0d is %0d, model %0d", index, bit_got[index], job_expected[index]));
      end
    end
    if (int'(done_cost) != job_cost) fail($sformatf("cost %0d, model %0d", done_cost, job_cost));
    if (job_continuous != 0) begin
      for (int n = 0; n < VIT_STATES; n++) begin
        int saved = int'(done_metrics[n*VIT_SAVE_W+:VIT_SAVE_W]);
        if (saved != job_metrics_out[n]) begin
          fail($sformatf("saved metric %0d is %0d, model %0d", n, saved, job_metrics_out[n]));
        end
      end
    end
    @(posedge clk);
    if (done_count != 1) fail($sformatf("%0d done pulses", done_count));
  endtask

  initial begin
    longint limit;
    if (!$value$plusargs("LIMIT=%d", limit)) limit = 20000000;
    wait (cycle > limit);
    $fatal(1, "watchdog after %0d cycles", limit);
  end

  initial begin
    string case_dir;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    void'($value$plusargs("IDLE_MAX=%d", idle_max));
    void'($value$plusargs("RESET_RATE=%d", reset_percent));
    fd = $fopen({case_dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/jobs.txt", case_dir);
    if ($fscanf(fd, "%d", job_count) != 1) $fatal(1, "bad job count");
    if (job_count == 0) $fatal(1, "no jobs");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (jobs_run = 0; jobs_run < job_count; jobs_run++) begin
      int finished;
      read_job();
      fill_buffer();
      repeat ($urandom_range(idle_max)) @(posedge clk);

      // a reset in mid-job, then the same job from the first cycle after it
      if ($urandom_range(99) < reset_percent) begin
        attempt_job($urandom_range(2 * job_steps + 16), 1'b0, finished);
        if (finished) begin
          check_job();
          continue;
        end
        attempt_job(-1, 1'b1, finished);
      end else begin
        attempt_job(-1, 1'b0, finished);
      end
      check_job();
    end
    $fclose(fd);

    $display("%0d jobs, %0d resets in mid-job, at most 2 x steps + %0d cycles a job", job_count,
             resets, longest_overhead);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
