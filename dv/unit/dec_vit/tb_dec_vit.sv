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

  // jobs in flight, three slots so that the driver never overwrites a job still to be checked
  localparam int Slots = 3;

  int job_continuous[Slots];
  int job_zero[Slots];
  int job_g0[Slots];
  int job_g1[Slots];
  int job_inv0[Slots];
  int job_inv1[Slots];
  int job_steps[Slots];
  int job_bits[Slots];
  int job_base[Slots];
  int job_cost[Slots];
  int job_symbols[Slots][MaxSymbols];
  int job_metrics_in[Slots][VIT_STATES];
  int job_metrics_out[Slots][VIT_STATES];
  int job_expected[Slots][VIT_STEPS_MAX];

  int errors = 0;
  int job_count = 0;
  int resets = 0;
  int idle_max = 4;
  int reset_percent = 0;
  int early_percent = 0;
  int early_starts = 0;
  int longest_overhead = 0;

  // the running job, as the monitor sees it
  int running = -1;
  int checked = 0;
  longint accepted_at;
  logic traceback_seen = 1'b0;
  int traceback_job = -1;
  logic bit_seen[VIT_STEPS_MAX];
  logic bit_got[VIT_STEPS_MAX];
  int bit_count = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0d: job %0d: %s", cycle, running, message);
  endtask

  task automatic clear_bits();
    for (int index = 0; index < VIT_STEPS_MAX; index++) begin
      bit_seen[index] = 1'b0;
      bit_got[index]  = 1'b0;
    end
    bit_count = 0;
    traceback_seen = 1'b0;
  endtask

  task automatic check_job(input int slot);
    int overhead;
    if (bit_count != job_bits[slot]) begin
      fail($sformatf("%0d of %0d bits given", bit_count, job_bits[slot]));
    end
    for (int index = 0; index < job_bits[slot]; index++) begin
      if (bit_seen[index] && int'(bit_got[index]) != job_expected[slot][index]) begin
        fail($sformatf("bit %0d is %0d, model %0d", index, bit_got[index], job_expected[slot][index]
             ));
      end
    end
    if (int'(done_cost) != job_cost[slot]) begin
      fail($sformatf("cost %0d, model %0d", done_cost, job_cost[slot]));
    end
    if (job_continuous[slot] != 0) begin
      for (int n = 0; n < VIT_STATES; n++) begin
        int saved = int'(done_metrics[n*VIT_SAVE_W+:VIT_SAVE_W]);
        if (saved != job_metrics_out[slot][n]) begin
          fail($sformatf("saved metric %0d is %0d, model %0d", n, saved, job_metrics_out[slot][n]));
        end
      end
    end
    overhead = int'(cycle - accepted_at) - 2 * job_steps[slot];
    if (overhead > longest_overhead) longest_overhead = overhead;
    if (overhead > JobOverhead) begin
      fail($sformatf("%0d steps took %0d cycles", job_steps[slot], cycle - accepted_at));
    end
  endtask

  // bit port, done and the next start, in that order within a cycle
  always @(posedge clk) begin
    if (rst_n && buf_rd_en && traceback_seen) fail("a buffer read after the traceback began");
    if (rst_n && bit_valid) begin
      traceback_seen = 1'b1;
      traceback_job  = running;
      if (running < 0) begin
        fail("a bit outside a job");
      end else if (int'(bit_addr) >= job_bits[running%Slots]) begin
        fail($sformatf("bit address %0d of %0d bits", bit_addr, job_bits[running%Slots]));
      end else if (bit_seen[bit_addr]) begin
        fail($sformatf("bit %0d given twice", bit_addr));
      end else begin
        bit_seen[bit_addr] = 1'b1;
        bit_got[bit_addr]  = bit_value;
        bit_count++;
      end
    end
    if (rst_n && done_valid) begin
      if (running < 0) begin
        fail("done outside a job");
      end else begin
        check_job(running % Slots);
        clear_bits();
        checked++;
        running = -1;
      end
    end
    if (rst_n && start_valid && start_ready) begin
      if (running >= 0) fail("a job taken while one runs");
      running = checked;
      accepted_at = cycle;
    end
  end

  // case files
  int fd;

  function automatic int read_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "case file ends early");
    return value;
  endfunction

  task automatic read_job(input int slot);
    string tag;
    if ($fscanf(fd, "%s", tag) != 1 || tag != "job") $fatal(1, "bad job line");
    job_continuous[slot] = read_int();
    job_zero[slot] = read_int();
    job_g0[slot] = read_int();
    job_g1[slot] = read_int();
    job_inv0[slot] = read_int();
    job_inv1[slot] = read_int();
    job_steps[slot] = read_int();
    job_bits[slot] = read_int();
    job_base[slot] = read_int();
    job_cost[slot] = read_int();
    for (int index = 0; index < 2 * job_steps[slot]; index++) begin
      job_symbols[slot][index] = read_int();
    end
    for (int n = 0; n < VIT_STATES; n++) job_metrics_in[slot][n] = read_int();
    for (int n = 0; n < VIT_STATES; n++) job_metrics_out[slot][n] = read_int();
    for (int index = 0; index < job_bits[slot]; index++) job_expected[slot][index] = read_int();
  endtask

  // buffer contents: the job's symbols from its base, nonzero noise elsewhere
  task automatic fill_buffer(input int slot);
    for (int word = 0; word < BufWords; word++) begin
      for (int symbol = 0; symbol < 8; symbol++) begin
        int value = $urandom_range(14) - 7;
        if (value == 0) value = 7;
        buffer[word][4*symbol+:4] = 4'(value);
      end
    end
    for (int index = 0; index < 2 * job_steps[slot]; index++) begin
      int address = (job_base[slot] + index) % DEC_BUF_SYMBOLS;
      buffer[address/8][4*(address%8)+:4] = 4'(job_symbols[slot][index]);
    end
  endtask

  task automatic present_job(input int slot);
    start_valid <= 1'b1;
    start_continuous <= job_continuous[slot] != 0;
    start_zero <= job_zero[slot] != 0;
    start_code <= '0;
    start_code.code_type <= CODE_CONV;
    start_code.g0 <= VIT_K'(job_g0[slot]);
    start_code.g1 <= VIT_K'(job_g1[slot]);
    start_code.inv0 <= job_inv0[slot] != 0;
    start_code.inv1 <= job_inv1[slot] != 0;
    start_steps <= VIT_STEP_W'(job_steps[slot]);
    start_bits <= VIT_STEP_W'(job_bits[slot]);
    start_base <= DEC_BUF_ADDR_W'(job_base[slot]);
    for (int n = 0; n < VIT_STATES; n++) begin
      start_metrics[n*VIT_SAVE_W+:VIT_SAVE_W] <= VIT_SAVE_W'(job_metrics_in[slot][n]);
    end
  endtask

  task automatic withdraw_job();
    start_valid <= 1'b0;
    start_steps <= 'x;
    start_bits <= 'x;
    start_base <= 'x;
    start_metrics <= 'x;
  endtask

  // offer job n and return once it is taken
  task automatic offer_job(input int n, input bit at_once);
    present_job(n % Slots);
    @(posedge clk);
    if (at_once && !start_ready) fail("not ready in the first cycle after reset");
    while (!start_ready) @(posedge clk);
    withdraw_job();
  endtask

  // a reset some cycles into job n, which is then offered again in the first cycle after it
  task automatic reset_during(input int n);
    int wait_cycles = $urandom_range(2 * job_steps[n%Slots] + 16);
    repeat (wait_cycles) begin
      @(posedge clk);
      if (checked > n || done_valid) return;
    end
    rst_n <= 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    running = -1;
    clear_bits();
    rst_n <= 1'b1;
    resets++;
    offer_job(n, 1'b1);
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
    void'($value$plusargs("EARLY_RATE=%d", early_percent));
    fd = $fopen({case_dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/jobs.txt", case_dir);
    if ($fscanf(fd, "%d", job_count) != 1) $fatal(1, "bad job count");
    if (job_count == 0) $fatal(1, "no jobs");
    clear_bits();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int n = 0; n < job_count; n++) begin
      read_job(n % Slots);

      // the next job waits at the port once the running one has stopped reading the buffer
      if (n > 0 && $urandom_range(99) < early_percent) begin
        while (checked < n && traceback_job != n - 1) @(posedge clk);
        if (checked < n) early_starts++;
      end else begin
        while (checked < n) @(posedge clk);
        repeat ($urandom_range(idle_max)) @(posedge clk);
      end
      fill_buffer(n % Slots);
      offer_job(n, 1'b0);

      if ($urandom_range(99) < reset_percent) reset_during(n);
    end
    while (checked < job_count) @(posedge clk);
    $fclose(fd);

    $display("%0d jobs, %0d offered while one ran, %0d resets in mid-job, %s %0d cycles a job",
             job_count, early_starts, resets, "at most 2 x steps +", longest_overhead);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
