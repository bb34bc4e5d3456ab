module tb_rb_hs_cross;
  timeunit 1ns; timeprecision 1ps;

  // testbench state starts at its declaration and is updated with blocking
  // assignments in clocked processes on purpose
  // verilator lint_off PROCASSINIT
  // verilator lint_off BLKSEQ
  // clock periods and reset lengths come from plusargs and are never zero
  // verilator lint_off ZERODLY
  // word numbers are ints that index arrays shorter than their range
  // verilator lint_off UNUSEDSIGNAL

  localparam int Width = 64;
  localparam int Words = 1500;
  localparam int WatchdogCycles = 200000;
  localparam int TailWords = 200;

  typedef enum int {
    RESET_SOURCE,
    RESET_DEST,
    RESET_BOTH,
    RESET_TWICE
  } reset_kind_e;

  logic sclk;
  logic srst_n;
  logic s_valid;
  logic s_ready;
  logic [Width-1:0] s_data;
  logic dclk;
  logic drst_n;
  logic d_valid;
  logic [Width-1:0] d_data;

  int source_period_ps = 12220;
  int dest_period_ps = 2444;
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
  int send_percent = 50;
  bit stop_sends = 1'b0;
  bit source_in_reset_q = 1'b1;
  bit dest_in_reset_q = 1'b1;
  int source_cycles = 0;
  realtime accept_time[Words];
  realtime reset_start[$];
  realtime reset_end[$];
  bit reset_far_side[$];

  rb_hs_cross #(
      .WIDTH(Width)
  ) u_dut (
      .sclk   (sclk),
      .srst_n (srst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .dclk   (dclk),
      .drst_n (drst_n),
      .d_valid(d_valid),
      .d_data (d_data)
  );

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic logic [Width-1:0] word_pattern(input int word);
    return {32'(word), ~32'(word)};
  endfunction

  // clocks
  initial begin
    void'($value$plusargs("SOURCE_PERIOD_PS=%d", source_period_ps));
    void'($value$plusargs("RESET_EVENTS=%d", reset_events));
    flush_sweep = $test$plusargs("FLUSH_SWEEP");
    void'($value$plusargs("DEST_PERIOD_PS=%d", dest_period_ps));
    latency = 8.0 * ((source_period_ps > dest_period_ps ? source_period_ps : dest_period_ps) / 1000.0);
    sclk = 1'b0;
    #($urandom_range(0, source_period_ps) / 1000.0);
    forever #(source_period_ps / 2000.0) sclk = ~sclk;
  end

  initial begin
    dclk = 1'b0;
    #($urandom_range(0, dest_period_ps) / 1000.0);
    forever #(dest_period_ps / 2000.0) dclk = ~dclk;
  end

  // source
  always @(posedge sclk) begin
    source_cycles++;
    if (source_cycles > WatchdogCycles) $fatal(1, "watchdog: %0d source cycles", source_cycles);

    if (!srst_n) begin
      if (s_ready) fail("source ready in reset");
      s_valid <= next_word < word_limit;
      s_data  <= word_pattern(next_word);
    end else begin
      if (source_in_reset_q && s_ready) fail("source ready in the first cycle after reset");
      if (s_valid && s_ready) begin
        accept_time[next_word] = $realtime;
        next_word++;
      end
      if (s_valid && !s_ready) begin
        s_valid <= 1'b1;
      end else if (!stop_sends && next_word < word_limit && $urandom_range(99) < send_percent) begin
        s_valid <= 1'b1;
        s_data  <= word_pattern(next_word);
      end else begin
        s_valid <= 1'b0;
        s_data  <= {$urandom(), $urandom()};
      end
    end
    source_in_reset_q <= !srst_n;
  end

  function automatic bit droppable(input int word, input realtime now);
    for (int index = 0; index < reset_start.size(); index++) begin
      if (reset_start[index] < now && accept_time[word] < reset_end[index] + latency) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a word from before a source reset may still arrive within the latency,
  // and nothing from before the end of a destination reset may arrive after
  // it started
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

  // destination and scoreboard
  always @(posedge dclk) begin
    int word;
    if (!drst_n) begin
      if (d_valid) fail("destination valid in reset");
    end else begin
      if (dest_in_reset_q && d_valid) fail("destination valid in the first cycle after reset");
      if (d_valid) begin
        word = int'(d_data[Width-1:32]);
        if (d_data != word_pattern(word)) begin
          fail($sformatf("torn word %h", d_data));
        end else if (word <= last_read || word >= next_word) begin
          fail($sformatf("word %0d after word %0d with %0d accepted", word, last_read, next_word));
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
    end
    dest_in_reset_q <= !drst_n;
  end

  // resets
  task automatic pulse_source_reset(input int cycles);
    int index;
    @(posedge sclk);
    srst_n <= 1'b0;
    index = reset_start.size();
    reset_start.push_back($realtime);
    reset_end.push_back($realtime);
    reset_far_side.push_back(1'b0);
    repeat (cycles) @(posedge sclk);
    srst_n <= 1'b1;
    reset_end[index] = $realtime;
  endtask

  task automatic pulse_dest_reset(input int cycles);
    int index;
    @(posedge dclk);
    drst_n <= 1'b0;
    index = reset_start.size();
    reset_start.push_back($realtime);
    reset_end.push_back($realtime);
    reset_far_side.push_back(1'b1);
    repeat (cycles) @(posedge dclk);
    drst_n <= 1'b1;
    reset_end[index] = $realtime;
  endtask

  // a flush must finish within a bound, so the source has to open again
  task automatic expect_reopen();
    realtime bound = 5.0 * latency;
    realtime deadline;
    #(bound);
    deadline = $realtime + bound;
    while (!s_ready && $realtime < deadline) @(posedge sclk);
    if (!s_ready) fail("source still closed long after a reset");
  endtask

  task automatic reset_event(input reset_kind_e kind);
    case (kind)
      RESET_SOURCE: pulse_source_reset($urandom_range(1, 4));
      RESET_DEST:   pulse_dest_reset($urandom_range(1, 4));
      RESET_BOTH: begin
        fork
          pulse_source_reset($urandom_range(1, 3));
          pulse_dest_reset($urandom_range(1, 6));
        join
      end
      default: begin
        // the second reset lands while the flush of the first is under way,
        // at a delay that the sweep steps through one cycle at a time
        int delay = flush_sweep ? sweep_step / 4 % 16 : $urandom_range(0, 8);
        bit first_far = flush_sweep ? sweep_step[0] : $urandom_range(1) == 1;
        bit second_far = flush_sweep ? sweep_step[1] : $urandom_range(1) == 1;
        sweep_step++;
        if (first_far) pulse_dest_reset($urandom_range(1, 3));
        else pulse_source_reset($urandom_range(1, 3));
        if (second_far) begin
          repeat (delay) @(posedge dclk);
          pulse_dest_reset(1);
        end else begin
          repeat (delay) @(posedge sclk);
          pulse_source_reset(1);
        end
      end
    endcase
    expect_reopen();
  endtask

  initial begin
    srst_n  = 1'b0;
    drst_n  = 1'b0;
    s_valid = 1'b0;
    s_data  = '0;
    reset_start.push_back(0.0);
    reset_end.push_back(0.0);
    reset_far_side.push_back(1'b1);
    fork
      repeat (4) @(posedge sclk);
      repeat (4) @(posedge dclk);
    join
    if ($urandom_range(1) == 1) begin
      srst_n <= 1'b1;
      repeat (3) @(posedge dclk);
      drst_n <= 1'b1;
    end else begin
      drst_n <= 1'b1;
      repeat (2) @(posedge sclk);
      srst_n <= 1'b1;
    end
    reset_end[0] = $realtime;

    for (int event_index = 0; event_index < reset_events; event_index++) begin
      repeat (flush_sweep ? $urandom_range(
          20, 60
      ) : $urandom_range(
          40, 300
      )) begin
        @(posedge sclk);
        if ($urandom_range(19) == 0) send_percent = $urandom_range(1, 4) * 25;
      end
      reset_event(flush_sweep ? RESET_TWICE : reset_kind_e'(event_index % 4));
    end

    send_percent = 75;
    // words after the last reset must all arrive
    word_limit   = Words;
    wait (next_word >= Words);
    stop_sends = 1'b1;
    repeat (100) @(posedge sclk);

    if (last_read != next_word - 1) begin
      fail($sformatf("last word delivered %0d of %0d accepted", last_read, next_word));
    end
    if (drops == 0) fail("no reset dropped a word, so flushing was never exercised");
    $display("words accepted %0d, delivered %0d, dropped %0d, resets %0d", next_word, deliveries,
             drops, reset_start.size());
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
