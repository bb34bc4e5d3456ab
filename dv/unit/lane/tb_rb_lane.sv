`timescale 1ns / 1ps

module tb_rb_lane #(
    parameter bit USE_CODE = 1'b0
);
  import rb_pkg::*;

  localparam int unsigned MAX_JOBS = 512;
  localparam int unsigned MAX_WORDS = MAX_JOBS * 2 * CHUNK_WORDS;
  localparam int unsigned WINDOW_CHIPS = 288;
  localparam int unsigned WORD_LINE_W = 2 + WPOS_W + 1 + RING_WORD_W;

  typedef struct packed {
    logic [CH_W-1:0]         ch;
    logic [SLOT_W-1:0]       pilot_slot;
    logic [SLOT_W-1:0]       data_slot;
    logic                    data_en;
    logic [CHIP_IDX_W-1:0]   start;
    logic [3:0]              beats;
    lfsr_state_t             pilot_lfsr;
    lfsr_state_t             data_lfsr;
    logic [CHIP_IDX_W-1:0]   capture;
    logic [SEC_IDX_W-1:0]    pilot_sec_base;
    logic [SEC_LEN_W-1:0]    pilot_sec_len;
    logic [SEC_IDX_W-1:0]    pilot_sec_idx;
    logic [SEC_IDX_W-1:0]    data_sec_base;
    logic [SEC_LEN_W-1:0]    data_sec_len;
    logic [SEC_IDX_W-1:0]    data_sec_idx;
    logic [WINDOW_CHIPS-1:0] pilot_window;
    logic [WINDOW_CHIPS-1:0] data_window;
    logic [2:0]              sec_pilot;
    logic [2:0]              sec_data;
    lfsr_state_t             next_pilot_lfsr;
    lfsr_state_t             next_data_lfsr;
  } chip_line_t;

  typedef struct packed {
    stream_t                stream;
    logic [WPOS_W-1:0]      wpos;
    logic                   overrun;
    logic [RING_WORD_W-1:0] data;
  } word_line_t;

  logic clk;
  logic rst_n;

  rb_job_if job_port ();
  rb_writeback_if wb_port ();
  rb_dump_if dump_port ();
  rb_ring_rd_if ring_port ();
  rb_chip_if chip_port ();

  rb_lane #(
      .LANE(0)
  ) u_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .job      (job_port.lane),
      .writeback(wb_port.lane),
      .dump     (dump_port.lane),
      .ring     (ring_port.requester),
      .chip     (chip_port.lane)
  );

  // chip windows from the code generator, or from the case file
  rb_chip_if code_ports[2] ();
  rb_mem_wr_if mem_port ();

  if (USE_CODE) begin : g_code
    // the synchronization unit's read port stays idle here
    rb_sec_rd_if sec_rd ();

    assign sec_rd.valid = 1'b0;
    assign sec_rd.ch = '0;
    assign sec_rd.word = '0;

    rb_code #(
        .LANES   (1),
        .CHANNELS(80)
    ) u_code (
        .clk   (clk),
        .rst_n (rst_n),
        .chip  (code_ports),
        .mem_wr(mem_port.code),
        .sec_rd(sec_rd)
    );

    assign code_ports[0].req_valid = chip_port.req_valid;
    assign code_ports[0].req_ch = chip_port.req_ch;
    assign code_ports[0].req_pilot_slot = chip_port.req_pilot_slot;
    assign code_ports[0].req_data_slot = chip_port.req_data_slot;
    assign code_ports[0].req_data_en = chip_port.req_data_en;
    assign code_ports[0].req_start = chip_port.req_start;
    assign code_ports[0].req_beats = chip_port.req_beats;
    assign code_ports[0].req_pilot_lfsr = chip_port.req_pilot_lfsr;
    assign code_ports[0].req_data_lfsr = chip_port.req_data_lfsr;
    assign code_ports[0].req_capture = chip_port.req_capture;
    assign code_ports[0].req_pilot_sec_base = chip_port.req_pilot_sec_base;
    assign code_ports[0].req_pilot_sec_len = chip_port.req_pilot_sec_len;
    assign code_ports[0].req_pilot_sec_idx = chip_port.req_pilot_sec_idx;
    assign code_ports[0].req_data_sec_base = chip_port.req_data_sec_base;
    assign code_ports[0].req_data_sec_len = chip_port.req_data_sec_len;
    assign code_ports[0].req_data_sec_idx = chip_port.req_data_sec_idx;
    assign chip_port.req_ready = code_ports[0].req_ready;
    assign chip_port.beat_valid = code_ports[0].beat_valid;
    assign chip_port.beat_last = code_ports[0].beat_last;
    assign chip_port.beat_pilot = code_ports[0].beat_pilot;
    assign chip_port.beat_data = code_ports[0].beat_data;
    assign chip_port.sec_pilot = code_ports[0].sec_pilot;
    assign chip_port.sec_data = code_ports[0].sec_data;
    assign chip_port.next_pilot_lfsr = code_ports[0].next_pilot_lfsr;
    assign chip_port.next_data_lfsr = code_ports[0].next_data_lfsr;

    // the acquisition port stays idle
    assign code_ports[1].req_valid = 1'b0;
    assign code_ports[1].req_ch = '0;
    assign code_ports[1].req_pilot_slot = '0;
    assign code_ports[1].req_data_slot = '0;
    assign code_ports[1].req_data_en = 1'b0;
    assign code_ports[1].req_start = '0;
    assign code_ports[1].req_beats = '0;
    assign code_ports[1].req_pilot_lfsr = '0;
    assign code_ports[1].req_data_lfsr = '0;
    assign code_ports[1].req_capture = '0;
    assign code_ports[1].req_pilot_sec_base = '0;
    assign code_ports[1].req_pilot_sec_len = '0;
    assign code_ports[1].req_pilot_sec_idx = '0;
    assign code_ports[1].req_data_sec_base = '0;
    assign code_ports[1].req_data_sec_len = '0;
    assign code_ports[1].req_data_sec_idx = '0;
  end else begin : g_model
    assign chip_port.req_ready = rst_n && !chip_busy;
    assign chip_port.beat_valid = model_beat_valid;
    assign chip_port.beat_last = model_beat_last;
    assign chip_port.beat_pilot = model_beat_pilot;
    assign chip_port.beat_data = model_beat_data;
    assign chip_port.sec_pilot = model_sec_pilot;
    assign chip_port.sec_data = model_sec_data;
    assign chip_port.next_pilot_lfsr = model_next_pilot;
    assign chip_port.next_data_lfsr = model_next_data;
  end

  initial clk = 1'b0;
  always #1.222 clk = !clk;

  // case files
  string                              case_dir;
  int                                 job_count;
  int                                 word_count;
  int                                 chip_count;
  int                                 loss_count;
  job_t                               jobs             [  MAX_JOBS];
  writeback_t                         expect_wb        [  MAX_JOBS];
  dump_t                              expect_dump      [  MAX_JOBS];
  logic                               expect_has_dump  [  MAX_JOBS];
  word_line_t                         words            [ MAX_WORDS];
  chip_line_t                         chips            [MAX_JOBS*2];
  real                                loss_ref_i       [  MAX_JOBS];
  real                                loss_ref_q       [  MAX_JOBS];
  int                                 wb_seen;
  int                                 memory_count;
  logic        [2+12+CODE_WORD_W-1:0] memory           [      8192];

  // chip port model outputs
  logic                               model_beat_valid;
  logic                               model_beat_last;
  logic        [       CHIP_BEAT-1:0] model_beat_pilot;
  logic        [       CHIP_BEAT-1:0] model_beat_data;
  logic        [                 2:0] model_sec_pilot;
  logic        [                 2:0] model_sec_data;
  lfsr_state_t                        model_next_pilot;
  lfsr_state_t                        model_next_data;

  // run options
  int                                 stall_percent;
  int                                 ring_latency_max;
  int                                 chip_latency_max;
  int                                 max_cycles;
  bit                                 measure_idle;
  int                                 reset_job;
  int                                 reset_delay;
  int                                 resume_window;
  int                                 errors;
  longint                             cycle;

  function automatic int open_list(input string name, output int count);
    int handle;
    handle = $fopen({case_dir, "/", name, ".txt"}, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s/%s.txt", case_dir, name);
    end
    if ($fscanf(handle, "%d\n", count) != 1) begin
      $fatal(1, "no count in %s.txt", name);
    end
    return handle;
  endfunction

  task automatic load_case();
    int handle;
    int count;
    int flag;
    logic [$bits(job_t)-1:0] job_bits;
    logic [$bits(writeback_t)-1:0] wb_bits;
    logic [$bits(dump_t)-1:0] dump_bits;
    logic [WORD_LINE_W-1:0] word_bits;
    logic [$bits(chip_line_t)-1:0] chip_bits;

    handle = open_list("jobs", job_count);
    if (job_count > MAX_JOBS) $fatal(1, "too many jobs");
    for (int k = 0; k < job_count; k++) begin
      if ($fscanf(handle, "%h\n", job_bits) != 1) $fatal(1, "bad job line %0d", k);
      jobs[k] = job_t'(job_bits);
    end
    $fclose(handle);

    handle = open_list("writebacks", count);
    if (count != job_count) $fatal(1, "writeback count %0d for %0d jobs", count, job_count);
    for (int k = 0; k < count; k++) begin
      if ($fscanf(handle, "%h\n", wb_bits) != 1) $fatal(1, "bad writeback line %0d", k);
      expect_wb[k] = writeback_t'(wb_bits);
    end
    $fclose(handle);

    handle = open_list("dumps", count);
    if (count != job_count) $fatal(1, "dump count %0d for %0d jobs", count, job_count);
    for (int k = 0; k < count; k++) begin
      if ($fscanf(handle, "%d %h\n", flag, dump_bits) != 2) $fatal(1, "bad dump line %0d", k);
      expect_has_dump[k] = flag != 0;
      expect_dump[k] = dump_t'(dump_bits);
    end
    $fclose(handle);

    handle = open_list("words", word_count);
    if (word_count > MAX_WORDS) $fatal(1, "too many words");
    for (int k = 0; k < word_count; k++) begin
      if ($fscanf(handle, "%h\n", word_bits) != 1) $fatal(1, "bad word line %0d", k);
      words[k] = word_line_t'(word_bits);
    end
    $fclose(handle);

    handle = open_list("chips", chip_count);
    for (int k = 0; k < chip_count; k++) begin
      if ($fscanf(handle, "%h\n", chip_bits) != 1) $fatal(1, "bad chip line %0d", k);
      chips[k] = chip_line_t'(chip_bits);
    end
    $fclose(handle);

    handle = open_list("memory", memory_count);
    for (int k = 0; k < memory_count; k++) begin
      if ($fscanf(handle, "%h\n", memory[k]) != 1) $fatal(1, "bad memory line %0d", k);
    end
    $fclose(handle);

    handle = open_list("loss_ref", loss_count);
    for (int k = 0; k < loss_count; k++) begin
      if ($fscanf(handle, "%f %f\n", loss_ref_i[k], loss_ref_q[k]) != 2) begin
        $fatal(1, "bad loss line %0d", k);
      end
    end
    $fclose(handle);
  endtask

  // code generator memories through its host write port
  task automatic load_code();
    for (int k = 0; k < memory_count; k++) begin
      mem_port.valid  <= 1'b1;
      mem_port.target <= mem_target_t'(memory[k][2+12+CODE_WORD_W-1-:2]);
      mem_port.addr   <= memory[k][12+CODE_WORD_W-1-:12];
      mem_port.data   <= memory[k][CODE_WORD_W-1:0];
      do @(posedge clk); while (!mem_port.ready);
    end
    mem_port.valid <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // scheduler: every job in order, valid held until ready, a channel's next job only after
  // the writeback of its previous one
  int jobs_sent;

  // Drop valid only when the next job has to wait. Verilator commits two nonblocking writes
  // from one process in a time step in source order rather than run order, and the drop
  // would hide a job offered at once.
  task automatic drive_jobs();
    int previous;
    int gap;
    for (int k = 0; k < job_count; k++) begin
      gap = 0;
      if (stall_percent != 0 && k != reset_job + 1) begin
        gap = $urandom_range(0, 40);
      end
      previous = -1;
      for (int e = 0; e < k; e++) begin
        if (jobs[e].ch == jobs[k].ch) previous = e;
      end
      if (gap != 0 || wb_seen <= previous || (k == reset_job && wb_seen < k)) begin
        job_port.valid <= 1'b0;
        job_port.job   <= job_t'($urandom);
        repeat (gap) @(posedge clk);
        while (wb_seen <= previous || (k == reset_job && wb_seen < k)) @(posedge clk);
      end
      job_port.valid <= 1'b1;
      job_port.job   <= jobs[k];
      do @(posedge clk); while (!job_port.ready);
      jobs_sent++;
      if (k == reset_job) begin
        job_port.valid <= 1'b0;
        job_port.job   <= job_t'($urandom);
        repeat (reset_delay) @(posedge clk);
        core_reset(k + 1);
      end
    end
    job_port.valid <= 1'b0;
    job_port.job   <= job_t'($urandom);
  endtask

  // code generator model: one window at a time, answers from the case file
  int chip_taken;
  bit chip_busy;

  task automatic serve_chips();
    chip_line_t line;
    forever begin
      @(posedge clk);
      if (chip_port.req_valid && chip_port.req_ready) begin
        if (chip_taken >= chip_count) begin
          $error("chip request %0d beyond the %0d expected", chip_taken, chip_count);
          errors++;
          continue;
        end
        line = chips[chip_taken];
        check_chip_request(line, chip_taken);
        chip_taken++;
        if (USE_CODE) continue;
        chip_busy <= 1'b1;
        repeat ($urandom_range(
            12, chip_latency_max
        )) begin
          @(posedge clk);
          if (!rst_n) break;
        end
        for (int b = 0; b < int'(line.beats) && rst_n; b++) begin
          if (stall_percent != 0) begin
            while ($urandom_range(
                0, 99
            ) < stall_percent) begin
              model_beat_valid <= 1'b0;
              @(posedge clk);
            end
          end
          model_beat_valid <= 1'b1;
          model_beat_last <= (b == int'(line.beats) - 1);
          model_beat_pilot <= line.pilot_window[b*CHIP_BEAT+:CHIP_BEAT];
          model_beat_data <= line.data_window[b*CHIP_BEAT+:CHIP_BEAT];
          model_sec_pilot <= (b == 0) ? line.sec_pilot : 3'($urandom);
          model_sec_data <= (b == 0) ? line.sec_data : 3'($urandom);
          model_next_pilot <= (b == int'(line.beats) - 1) ? line.next_pilot_lfsr :
                                                                     lfsr_state_t'($urandom);
          model_next_data <= (b == int'(line.beats) - 1) ? line.next_data_lfsr :
                                                                    lfsr_state_t'($urandom);
          @(posedge clk);
        end

        // a reset drops the window
        model_beat_valid <= 1'b0;
        model_beat_last <= 1'b0;
        chip_busy <= 1'b0;
      end
    end
  endtask

  // beats of the code generator against the case file
  int code_window;
  int code_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_window = resume_window;
      code_beat   = 0;
    end else if (USE_CODE && chip_port.beat_valid) begin
      if (code_window >= chip_count) begin
        $error("beat of chip window %0d beyond the %0d expected", code_window, chip_count);
        errors++;
      end else begin
        check_beat(chips[code_window], code_window, code_beat);
      end
      code_beat++;
      if (chip_port.beat_last) begin
        code_window++;
        code_beat = 0;
      end
    end
  end

  task automatic check_beat(input chip_line_t line, input int window, input int beat);
    logic [CHIP_BEAT-1:0] want_pilot;
    logic [CHIP_BEAT-1:0] want_data;
    want_pilot = line.pilot_window[beat*CHIP_BEAT+:CHIP_BEAT];
    want_data  = line.data_window[beat*CHIP_BEAT+:CHIP_BEAT];
    if (chip_port.beat_pilot !== want_pilot || chip_port.beat_data !== want_data) begin
      $error("chip window %0d beat %0d: pilot %h data %h, expected %h %h", window, beat,
             chip_port.beat_pilot, chip_port.beat_data, want_pilot, want_data);
      errors++;
    end
    if (beat == 0 && (chip_port.sec_pilot !== line.sec_pilot ||
                      chip_port.sec_data !== line.sec_data)) begin
      $error("chip window %0d: secondary %b %b, expected %b %b", window, chip_port.sec_pilot,
             chip_port.sec_data, line.sec_pilot, line.sec_data);
      errors++;
    end
    if (chip_port.beat_last && (chip_port.next_pilot_lfsr !== line.next_pilot_lfsr ||
                                chip_port.next_data_lfsr !== line.next_data_lfsr)) begin
      $error("chip window %0d: LFSR states %h %h, expected %h %h", window,
             chip_port.next_pilot_lfsr, chip_port.next_data_lfsr, line.next_pilot_lfsr,
             line.next_data_lfsr);
      errors++;
    end
  endtask

  task automatic check_chip_request(input chip_line_t line, input int index);
    if (chip_port.req_ch !== line.ch || chip_port.req_pilot_slot !== line.pilot_slot ||
        chip_port.req_data_slot !== line.data_slot || chip_port.req_data_en !== line.data_en ||
        chip_port.req_start !== line.start || chip_port.req_beats !== line.beats ||
        chip_port.req_pilot_lfsr !== line.pilot_lfsr || chip_port.req_capture !== line.capture ||
        (line.data_en && chip_port.req_data_lfsr !== line.data_lfsr) ||
        chip_port.req_pilot_sec_base !== line.pilot_sec_base ||
        chip_port.req_pilot_sec_len !== line.pilot_sec_len ||
        chip_port.req_pilot_sec_idx !== line.pilot_sec_idx ||
        chip_port.req_data_sec_base !== line.data_sec_base ||
        chip_port.req_data_sec_len !== line.data_sec_len ||
        chip_port.req_data_sec_idx !== line.data_sec_idx) begin
      $error(
          "chip request %0d: ch %0d start %0d capture %0d sec %0d/%0d, expected ch %0d start %0d capture %0d sec %0d/%0d",
          index, chip_port.req_ch, chip_port.req_start, chip_port.req_capture,
          chip_port.req_pilot_sec_idx, chip_port.req_data_sec_idx, line.ch, line.start,
          line.capture, line.pilot_sec_idx, line.data_sec_idx);
      errors++;
    end
  endtask

  // ring model: in-order answers at least three cycles after the request
  int     ring_taken;
  int     resp_queue [$];
  longint resp_due   [$];

  always_ff @(posedge clk) begin
    ring_port.req_ready <= rst_n && (stall_percent == 0 || $urandom_range(0, 99) >= stall_percent);
  end

  always @(posedge clk) begin
    if (rst_n && ring_port.req_valid && ring_port.req_ready) begin
      if (ring_taken >= word_count) begin
        $error("ring request %0d beyond the %0d expected", ring_taken, word_count);
        errors++;
      end else begin
        if (ring_port.req_stream !== words[ring_taken].stream ||
            ring_port.req_wpos !== words[ring_taken].wpos) begin
          $error("ring request %0d: stream %0d position %0d, expected %0d %0d", ring_taken,
                 ring_port.req_stream, ring_port.req_wpos, words[ring_taken].stream,
                 words[ring_taken].wpos);
          errors++;
        end
        resp_queue.push_back(ring_taken);
        resp_due.push_back(cycle + longint'($urandom_range(3, ring_latency_max)));
      end
      ring_taken++;
    end
  end

  always @(posedge clk) begin
    ring_port.resp_valid <= 1'b0;
    ring_port.resp_data <= {8{$urandom}};
    ring_port.resp_overrun <= 1'b0;
    if (!rst_n) begin
      resp_queue.delete();
      resp_due.delete();
    end else if (resp_queue.size() != 0 && resp_due[0] <= cycle) begin
      ring_port.resp_valid <= 1'b1;
      ring_port.resp_data <= words[resp_queue[0]].data;
      ring_port.resp_overrun <= words[resp_queue[0]].overrun;
      void'(resp_queue.pop_front());
      void'(resp_due.pop_front());
    end
  end

  // writeback and dump checks in job order
  int dump_seen;
  int dump_expected_index;
  real lane_prompt_i[MAX_JOBS];
  real lane_prompt_q[MAX_JOBS];

  // +WB_HOLD=N keeps writeback ready low for N cycles after each valid rises
  int wb_hold;
  int wb_wait;

  always_ff @(posedge clk) begin
    wb_wait <= wb_port.valid && !(wb_port.ready) ? wb_wait + 1 : 0;
    wb_port.ready <= rst_n && wb_port.valid && wb_wait >= wb_hold &&
        (stall_percent == 0 || $urandom_range(
        0, 99
    ) >= stall_percent);
    dump_port.ready <= rst_n && (stall_percent == 0 || $urandom_range(0, 99) >= stall_percent);
  end

  always @(posedge clk) begin
    if (rst_n && wb_port.valid && wb_port.ready) begin
      if (wb_seen >= job_count) begin
        $error("writeback %0d beyond the %0d jobs", wb_seen, job_count);
        errors++;
      end else begin
        if (wb_port.wb !== expect_wb[wb_seen]) begin
          report_writeback(wb_seen);
        end
        lane_prompt_i[wb_seen] += real'($signed(wb_port.wb.dyn.sums[0][TAP_P].i));
        lane_prompt_q[wb_seen] += real'($signed(wb_port.wb.dyn.sums[0][TAP_P].q));
      end
      wb_seen++;
    end
    if (rst_n && dump_port.valid && dump_port.ready) begin
      while (dump_expected_index < job_count && !expect_has_dump[dump_expected_index]) begin
        dump_expected_index++;
      end
      if (dump_expected_index >= job_count) begin
        $error("unexpected dump of channel %0d chunk %0d", dump_port.dump.ch, dump_port.dump.chunk);
        errors++;
      end else begin
        if (dump_port.dump !== expect_dump[dump_expected_index]) begin
          report_dump(dump_expected_index);
        end
        lane_prompt_i[dump_expected_index] += real'($signed(dump_port.dump.sums[0][TAP_P].i));
        lane_prompt_q[dump_expected_index] += real'($signed(dump_port.dump.sums[0][TAP_P].q));
        dump_expected_index++;
      end
      dump_seen++;
    end
  end

  task automatic report_writeback(input int index);
    writeback_t got;
    writeback_t want;
    got  = wb_port.wb;
    want = expect_wb[index];
    errors++;
    $error("writeback %0d of channel %0d chunk %0d differs", index, want.ch, want.chunk);
    $display("  boundary %0d/%0d overrun %0d/%0d", got.boundary, want.boundary, got.overrun,
             want.overrun);
    $display("  nco got  %h", got.dyn.nco);
    $display("  nco want %h", want.dyn.nco);
    $display("  lfsr got %h want %h", got.dyn.lfsr, want.dyn.lfsr);
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      for (int tap = 0; tap < N_TAPS; tap++) begin
        if (got.dyn.sums[lobe][tap] !== want.dyn.sums[lobe][tap]) begin
          $display("  sums lobe %0d tap %0d got %0d %0d want %0d %0d", lobe, tap,
                   $signed(got.dyn.sums[lobe][tap].i), $signed(got.dyn.sums[lobe][tap].q),
                   $signed(want.dyn.sums[lobe][tap].i), $signed(want.dyn.sums[lobe][tap].q));
        end
      end
    end
  endtask

  task automatic report_dump(input int index);
    dump_t got;
    dump_t want;
    got  = dump_port.dump;
    want = expect_dump[index];
    errors++;
    $error("dump of job %0d, channel %0d, differs", index, want.ch);
    $display("  chunk %0d/%0d offset %0d/%0d code %0d.%h/%0d.%h", got.chunk, want.chunk,
             got.offset, want.offset, got.code_idx, got.code_frac, want.code_idx, want.code_frac);
    $display("  saturated %b/%b overrun %0d/%0d sync %0d/%0d sec %h/%h", got.saturated,
             want.saturated, got.overrun, want.overrun, got.sync_applied, want.sync_applied,
             got.sec_idx, want.sec_idx);
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      for (int tap = 0; tap < N_TAPS; tap++) begin
        if (got.sums[lobe][tap] !== want.sums[lobe][tap]) begin
          $display("  sums lobe %0d tap %0d got %0d %0d want %0d %0d", lobe, tap,
                   $signed(got.sums[lobe][tap].i), $signed(got.sums[lobe][tap].q),
                   $signed(want.sums[lobe][tap].i), $signed(want.sums[lobe][tap].q));
        end
      end
    end
  endtask

  // idle cycles between passes
  int passes_started;
  int worst_idle;
  int idle_run;
  bit pass_active;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (u_lane.dp_issue) begin
        if (u_lane.dp_group == '0) begin
          if (passes_started != 0 && idle_run > worst_idle) begin
            worst_idle = idle_run;
          end
          passes_started++;
        end
        idle_run = 0;
        pass_active = 1'b1;
      end else if (pass_active) begin
        idle_run++;
      end
    end
  end

  // correlation loss against the double-precision prompt sums
  task automatic report_loss();
    real cross_i;
    real cross_q;
    real power_lane;
    real power_ref;
    real rho2;
    real loss_db;
    cross_i = 0.0;
    cross_q = 0.0;
    power_lane = 0.0;
    power_ref = 0.0;
    for (int k = 0; k < loss_count; k++) begin
      cross_i += lane_prompt_i[k] * loss_ref_i[k] + lane_prompt_q[k] * loss_ref_q[k];
      cross_q += lane_prompt_q[k] * loss_ref_i[k] - lane_prompt_i[k] * loss_ref_q[k];
      power_lane += lane_prompt_i[k] ** 2 + lane_prompt_q[k] ** 2;
      power_ref += loss_ref_i[k] ** 2 + loss_ref_q[k] ** 2;
    end
    rho2 = (cross_i ** 2 + cross_q ** 2) / (power_lane * power_ref);
    loss_db = -10.0 * $log10(rho2);
    $display("correlation loss %.4f dB over %0d chunks at 45 dB-Hz (limit 0.2 dB)", loss_db,
             loss_count);
    if (!(loss_db <= 0.2)) begin
      $error("correlation loss %.4f dB above 0.2 dB", loss_db);
      errors++;
    end
  endtask

  // core reset with job `resume - 1` in flight; the next job is offered in the first cycle
  // after the reset ends
  int first_word[MAX_JOBS+1];
  int first_chip[MAX_JOBS+1];

  task automatic core_reset(input int resume);
    rst_n <= 1'b0;
    repeat (6) @(posedge clk);
    if (wb_seen != resume - 1) begin
      $error("job %0d was not in flight at the reset (%0d writebacks)", resume - 1, wb_seen);
      errors++;
    end
    $display("reset with job %0d in flight, %0d of its ring words and %0d chip windows requested",
             resume - 1, ring_taken - first_word[resume-1], chip_taken - first_chip[resume-1]);
    ring_taken = first_word[resume];
    chip_taken = first_chip[resume];
    resume_window = first_chip[resume];
    wb_seen = resume;
    dump_expected_index = resume;
    rst_n <= 1'b1;
  endtask

  // watchdog
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    wait (rst_n);
    repeat (max_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles, %0d of %0d writebacks", max_cycles, wb_seen, job_count);
  end

  initial begin
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = "cases";
    if (!$value$plusargs("STALL=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("WB_HOLD=%d", wb_hold)) wb_hold = 0;
    if (!$value$plusargs("RING_LATENCY=%d", ring_latency_max)) ring_latency_max = 12;
    if (!$value$plusargs("CHIP_LATENCY=%d", chip_latency_max)) chip_latency_max = 60;
    measure_idle = $test$plusargs("MEASURE_IDLE");
    if (!$value$plusargs("RESET_JOB=%d", reset_job)) reset_job = -1;
    if (!$value$plusargs("RESET_DELAY=%d", reset_delay)) reset_delay = 150;
    resume_window = 0;
    load_case();
    first_word[0] = 0;
    first_chip[0] = 0;
    for (int k = 0; k < job_count; k++) begin
      first_chip[k+1] = first_chip[k] + (jobs[k].cfg.lane.split ? 2 : 1);
      first_word[k+1] = first_chip[k+1] * CHUNK_WORDS;
    end

    rst_n = 1'b0;
    job_port.valid = 1'b0;
    model_beat_valid = 1'b0;
    model_beat_last = 1'b0;
    mem_port.valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (USE_CODE) begin
      load_code();
    end

    fork
      drive_jobs();
      serve_chips();
    join_none

    wait (wb_seen == job_count);
    repeat (50) @(posedge clk);

    if (ring_taken != word_count) begin
      $error("%0d ring words requested, %0d expected", ring_taken, word_count);
      errors++;
    end
    if (chip_taken != chip_count) begin
      $error("%0d chip windows requested, %0d expected", chip_taken, chip_count);
      errors++;
    end
    for (int k = dump_expected_index; k < job_count; k++) begin
      if (expect_has_dump[k]) begin
        $error("dump of job %0d never came", k);
        errors++;
      end
    end
    $display("%0d jobs, %0d passes, %0d dumps, worst idle between passes %0d cycles", job_count,
             passes_started, dump_seen, worst_idle);
    if (measure_idle && worst_idle > 16) begin
      $error("%0d idle cycles between passes, limit 16", worst_idle);
      errors++;
    end
    if (loss_count != 0) begin
      report_loss();
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
