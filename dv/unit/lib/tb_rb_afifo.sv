module tb_rb_afifo;
  timeunit 1ns; timeprecision 1ps;

  // testbench state starts at its declaration and is updated with blocking
  // assignments in clocked processes on purpose
  // verilator lint_off PROCASSINIT
  // verilator lint_off BLKSEQ
  // clock periods and reset lengths come from plusargs and are never zero
  // verilator lint_off ZERODLY
  // word numbers are ints that index arrays shorter than their range
  // verilator lint_off UNUSEDSIGNAL

  localparam int Width = 32;
  localparam int DepthLog2 = 3;
  localparam int Words = 4000;
  localparam int WatchdogCycles = 200000;
  localparam int TailWords = 200;

  typedef enum int {
    RESET_WRITE,
    RESET_READ,
    RESET_BOTH,
    RESET_TWICE
  } reset_kind_e;

  logic wclk;
  logic wrst_n;
  logic w_valid;
  logic w_ready;
  logic [Width-1:0] w_data;
  logic rclk;
  logic rrst_n;
  logic r_valid;
  logic r_ready;
  logic [Width-1:0] r_data;

  int write_period_ps = 12220;
  int read_period_ps = 2444;
  realtime latency;
  int reset_events = 32;
  int word_limit = Words - TailWords;
  bit flush_sweep = 1'b0;
  int sweep_step = 0;

  int errors = 0;
  int next_word = 0;
  int last_read = -1;
  int deliveries = 0;
  int drops = 0;
  int write_percent = 50;
  int read_percent = 50;
  bit stop_writes = 1'b0;
  bit write_in_reset_q = 1'b1;
  bit read_in_reset_q = 1'b1;
  int write_cycles = 0;
  realtime accept_time[Words];
  realtime reset_start[$];
  realtime reset_end[$];
  bit reset_far_side[$];

  rb_afifo #(
      .WIDTH     (Width),
      .DEPTH_LOG2(DepthLog2)
  ) u_dut (
      .wclk   (wclk),
      .wrst_n (wrst_n),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_data (w_data),
      .rclk   (rclk),
      .rrst_n (rrst_n),
      .r_valid(r_valid),
      .r_ready(r_ready),
      .r_data (r_data)
  );

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // clocks
  initial begin
    void'($value$plusargs("WRITE_PERIOD_PS=%d", write_period_ps));
    void'($value$plusargs("RESET_EVENTS=%d", reset_events));
    flush_sweep = $test$plusargs("FLUSH_SWEEP");
    void'($value$plusargs("READ_PERIOD_PS=%d", read_period_ps));
    latency = 8.0 * ((write_period_ps > read_period_ps ? write_period_ps : read_period_ps) / 1000.0);
    wclk = 1'b0;
    #($urandom_range(0, write_period_ps) / 1000.0);
    forever #(write_period_ps / 2000.0) wclk = ~wclk;
  end

  initial begin
    rclk = 1'b0;
    #($urandom_range(0, read_period_ps) / 1000.0);
    forever #(read_period_ps / 2000.0) rclk = ~rclk;
  end

  // writer
  always @(posedge wclk) begin
    write_cycles++;
    if (write_cycles > WatchdogCycles) $fatal(1, "watchdog: %0d write cycles", write_cycles);

    if (!wrst_n) begin
      if (w_ready) fail("write port ready in reset");
      w_valid <= next_word < word_limit;
      w_data  <= Width'(next_word);
    end else begin
      if (write_in_reset_q && w_ready) fail("write port ready in the first cycle after reset");
      if (w_valid && w_ready) begin
        if (w_data != Width'(next_word)) fail("writer lost its own word");
        accept_time[next_word] = $realtime;
        next_word++;
      end
      if ((w_valid && !w_ready) && !stop_writes) begin
        w_valid <= 1'b1;
      end else if (!stop_writes && next_word < word_limit && $urandom_range(
              99
          ) < write_percent) begin
        w_valid <= 1'b1;
        w_data  <= Width'(next_word);
      end else begin
        w_valid <= 1'b0;
        w_data  <= $urandom();
      end
    end
    write_in_reset_q <= !wrst_n;
  end

  function automatic bit droppable(input int word, input realtime now);
    for (int index = 0; index < reset_start.size(); index++) begin
      if (reset_start[index] < now && accept_time[word] < reset_end[index] + latency) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a word from before a write reset may still leave within the latency, and
  // nothing from before the end of a read reset may leave after it started
  function automatic bit stale(input int word, input realtime now);
    for (int index = 0; index < reset_start.size(); index++) begin
      if (!reset_far_side[index]) begin
        if (accept_time[word] < reset_start[index] && now > reset_start[index] + latency)
          return 1'b1;
      end else if (accept_time[word] < reset_end[index] && now > reset_start[index]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the property of the formal proof: until the first reset in mid-traffic every word
  // leaves once, in order, and never ahead of the writer
  assert property (@(posedge rclk) disable iff (!rrst_n || reset_start.size() > 1)
      r_valid && r_ready |-> int'(r_data) == last_read + 1 && int'(r_data) < next_word)
  else fail("word out of order, repeated or ahead of the writer");

  // reader and scoreboard
  always @(posedge rclk) begin
    int word;
    if (!rrst_n) begin
      if (r_valid) fail("read port valid in reset");
      r_ready <= 1'b1;
    end else begin
      if (read_in_reset_q && r_valid) fail("read port valid in the first cycle after reset");
      if (r_valid && r_ready) begin
        word = int'(r_data);
        if (word <= last_read || word >= next_word) begin
          fail($sformatf(
               "read word %0d after word %0d with %0d accepted", word, last_read, next_word));
        end else begin
          for (int skipped = last_read + 1; skipped < word; skipped++) begin
            if (!droppable(skipped, $realtime)) fail($sformatf("word %0d lost", skipped));
            drops++;
          end
          if (stale(word, $realtime)) fail($sformatf("word %0d survived a flush", word));
          last_read = word;
          deliveries++;
        end
      end
      r_ready <= $urandom_range(99) < read_percent;
    end
    read_in_reset_q <= !rrst_n;
  end

  // resets and traffic phases
  task automatic pulse_write_reset(input int cycles);
    int index;
    @(posedge wclk);
    wrst_n <= 1'b0;
    index = reset_start.size();
    reset_start.push_back($realtime);
    reset_end.push_back($realtime);
    reset_far_side.push_back(1'b0);
    repeat (cycles) @(posedge wclk);
    wrst_n <= 1'b1;
    reset_end[index] = $realtime;
  endtask

  task automatic pulse_read_reset(input int cycles);
    int index;
    @(posedge rclk);
    rrst_n <= 1'b0;
    index = reset_start.size();
    reset_start.push_back($realtime);
    reset_end.push_back($realtime);
    reset_far_side.push_back(1'b1);
    repeat (cycles) @(posedge rclk);
    rrst_n <= 1'b1;
    reset_end[index] = $realtime;
  endtask

  // a flush must finish within a bound, so the write port has to open again
  task automatic expect_reopen();
    realtime bound = 5.0 * latency;
    realtime deadline;
    #(bound);
    deadline = $realtime + bound;
    while (!w_ready && $realtime < deadline) @(posedge wclk);
    if (!w_ready) fail("write port still closed long after a reset");
  endtask

  task automatic reset_event(input reset_kind_e kind);
    case (kind)
      RESET_WRITE: pulse_write_reset($urandom_range(1, 4));
      RESET_READ:  pulse_read_reset($urandom_range(1, 4));
      RESET_BOTH: begin
        fork
          pulse_write_reset($urandom_range(1, 3));
          pulse_read_reset($urandom_range(1, 6));
        join
      end
      default: begin
        // the second reset lands while the flush of the first is under way,
        // at a delay that the sweep steps through one cycle at a time
        int delay = flush_sweep ? sweep_step / 4 % 16 : $urandom_range(0, 8);
        bit first_far = flush_sweep ? sweep_step[0] : $urandom_range(1) == 1;
        bit second_far = flush_sweep ? sweep_step[1] : $urandom_range(1) == 1;
        sweep_step++;
        if (first_far) pulse_read_reset($urandom_range(1, 3));
        else pulse_write_reset($urandom_range(1, 3));
        if (second_far) begin
          repeat (delay) @(posedge rclk);
          pulse_read_reset(1);
        end else begin
          repeat (delay) @(posedge wclk);
          pulse_write_reset(1);
        end
      end
    endcase
    expect_reopen();
  endtask

  initial begin
    wrst_n  = 1'b0;
    rrst_n  = 1'b0;
    w_valid = 1'b0;
    w_data  = '0;
    r_ready = 1'b0;
    reset_start.push_back(0.0);
    reset_end.push_back(0.0);
    reset_far_side.push_back(1'b1);
    fork
      repeat (4) @(posedge wclk);
      repeat (4) @(posedge rclk);
    join
    if ($urandom_range(1) == 1) begin
      wrst_n <= 1'b1;
      repeat (3) @(posedge rclk);
      rrst_n <= 1'b1;
    end else begin
      rrst_n <= 1'b1;
      repeat (2) @(posedge wclk);
      wrst_n <= 1'b1;
    end
    reset_end[0] = $realtime;

    for (int event_index = 0; event_index < reset_events; event_index++) begin
      repeat (flush_sweep ? $urandom_range(
          20, 60
      ) : $urandom_range(
          40, 300
      )) begin
        @(posedge wclk);
        if ($urandom_range(19) == 0) begin
          write_percent = $urandom_range(1, 4) * 25;
          read_percent  = $urandom_range(1, 4) * 25;
        end
      end
      reset_event(flush_sweep ? RESET_TWICE : reset_kind_e'(event_index % 4));
    end

    write_percent = 75;
    read_percent = 50;
    // words after the last reset must all arrive
    word_limit = Words;
    wait (next_word >= Words);
    stop_writes  = 1'b1;
    read_percent = 100;
    repeat (200) @(posedge wclk);

    if (last_read != next_word - 1) begin
      fail($sformatf("last word read %0d of %0d accepted", last_read, next_word));
    end
    if (drops == 0) fail("no reset dropped a word, so flushing was never exercised");
    $display("words accepted %0d, delivered %0d, dropped %0d, resets %0d", next_word, deliveries,
             drops, reset_start.size());
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
