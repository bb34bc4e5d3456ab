module tb_dec_front;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_dec_pkg::*;

  localparam int L1Channels = 4;
  localparam int E5Channels = 4;
  localparam int Channels = L1Channels + E5Channels;
  localparam int Streams = Channels + E5Channels;
  localparam int MemWords = 256;
  localparam int Jobs = 16;
  localparam int MaxEvents = 40000;
  localparam int MaxJobs = 8192;
  localparam int MaxReleases = 64;
  localparam int FrameMax = 2048;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // register unit side
  dec_stream_cfg_t                       stream_cfg          [    Streams];
  dec_region_t                           stream_region       [    Streams];
  dec_format_t                           formats             [DEC_FORMATS];
  logic                                  commit_valid = 1'b0;
  logic            [   DEC_STREAM_W-1:0] commit_stream = '0;
  logic            [   DEC_STREAM_W-1:0] status_stream = '0;
  logic            [               31:0] status_word;

  // job unit side
  logic                                  job_valid;
  logic                                  job_ready = 1'b0;
  dec_job_t                              job;
  logic                                  job_abort;
  logic                                  job_copied = 1'b0;
  logic                                  mem_rd_valid = 1'b0;
  logic                                  mem_rd_ready;
  logic            [DEC_WORD_ADDR_W-1:0] mem_rd_addr = '0;
  logic                                  mem_rd_data_valid;
  logic            [     DEC_WORD_W-1:0] mem_rd_data;
  logic                                  ev_drop;
  logic                                  ev_flushed;
  logic                                  ev_lost;

  rb_sym_if symbols ();

  rb_dec_front #(
      .L1_CHANNELS(L1Channels),
      .E5_CHANNELS(E5Channels),
      .MEM_WORDS  (MemWords),
      .JOBS       (Jobs)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .symbols          (symbols),
      .stream_cfg       (stream_cfg),
      .stream_region    (stream_region),
      .formats          (formats),
      .commit_valid     (commit_valid),
      .commit_stream    (commit_stream),
      .status_stream    (status_stream),
      .status_word      (status_word),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job              (job),
      .job_abort        (job_abort),
      .job_copied       (job_copied),
      .mem_rd_valid     (mem_rd_valid),
      .mem_rd_ready     (mem_rd_ready),
      .mem_rd_addr      (mem_rd_addr),
      .mem_rd_data_valid(mem_rd_data_valid),
      .mem_rd_data      (mem_rd_data),
      .ev_drop          (ev_drop),
      .ev_flushed       (ev_flushed),
      .ev_lost          (ev_lost)
  );

  // stimulus
  int event_count = 0;
  longint event_cycle[MaxEvents];
  byte event_kind[MaxEvents];
  int event_a[MaxEvents];
  int event_b[MaxEvents];
  int event_c[MaxEvents];
  int event_d[MaxEvents];
  int event_e[MaxEvents];
  longint event_index[MaxEvents];
  int event_value[MaxEvents];
  int release_count = 0;
  longint release_start[MaxReleases];
  longint release_end[MaxReleases];

  // expected
  int expect_count = 0;
  int expect_stream[MaxJobs];
  int expect_start[MaxJobs];
  int expect_frame[MaxJobs];
  int expect_inverted[MaxJobs];
  int expect_polarity[MaxJobs];
  int expect_missed[MaxJobs];
  longint expect_index[MaxJobs];
  int expect_gen[MaxJobs];
  int expect_base[MaxJobs];
  int expect_size[MaxJobs];
  int expect_length[MaxJobs];
  string expect_soft[MaxJobs];
  int expect_status[Streams];
  int expect_drops;
  int expect_flushed;
  int expect_lost;
  int expect_jobs;

  int errors = 0;
  int drops = 0;
  int flushed = 0;
  int lost = 0;
  int taken = 0;
  int aborts = 0;
  int fifo_peak = 0;
  int burst_peak = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("tb_dec_front: cycle %0d: %s", cycle, message);
  endtask

  task automatic read_cases(input string dir);
    int file;
    int code;
    string kind;
    int format_number;
    int word0;
    int word1;
    int word2;
    int initial_commits = 0;

    file = $fopen({dir, "/stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "tb_dec_front: no stimulus in %s", dir);
    while (!$feof(
        file
    )) begin
      code = $fscanf(file, "%s", kind);
      if (code != 1) break;
      if (kind == "T") begin
        code = $fscanf(file, "%d %h %h %h", format_number, word0, word1, word2);
        formats[format_number] = '0;
        formats[format_number].ctrl = dec_format_ctrl_t'(word0);
        formats[format_number].pattern = DEC_PATTERN_MAX'(word1);
        formats[format_number].align = dec_format_align_t'(word2);
      end else if (kind == "R") begin
        code = $fscanf(file, "%d %d", release_start[release_count], release_end[release_count]);
        release_count++;
      end else begin
        event_kind[event_count] = byte'(kind.getc(0));
        if (kind == "S") begin
          code = $fscanf(
              file,
              "%d %d %d %d %d %d %h %h",
              event_cycle[event_count],
              event_a[event_count],
              event_b[event_count],
              event_c[event_count],
              event_d[event_count],
              event_e[event_count],
              event_index[event_count],
              event_value[event_count]
          );
        end else if (kind == "X") begin
          code = $fscanf(file, "%d", event_cycle[event_count]);
        end else if (kind == "F") begin
          code = $fscanf(file, "%d %d %d", event_cycle[event_count], event_a[event_count],
                         event_c[event_count]);
        end else begin
          code = $fscanf(
              file,
              "%d %d %d %d %d %d",
              event_cycle[event_count],
              event_a[event_count],
              event_b[event_count],
              event_c[event_count],
              event_d[event_count],
              event_e[event_count]
          );
          // the starting settings are committed one a cycle after reset
          if (event_cycle[event_count] == 0) begin
            initial_commits++;
            event_cycle[event_count] = 4 + initial_commits;
          end
        end
        event_count++;
      end
    end
    $fclose(file);

    file = $fopen({dir, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "tb_dec_front: no expected values in %s", dir);
    while (!$feof(
        file
    )) begin
      code = $fscanf(file, "%s", kind);
      if (code != 1) break;
      if (kind == "J") begin
        code = $fscanf(
            file,
            "%d %d %d %d %d %d %h %d %d %d %d %s",
            expect_stream[expect_count],
            expect_start[expect_count],
            expect_frame[expect_count],
            expect_inverted[expect_count],
            expect_polarity[expect_count],
            expect_missed[expect_count],
            expect_index[expect_count],
            expect_gen[expect_count],
            expect_base[expect_count],
            expect_size[expect_count],
            expect_length[expect_count],
            expect_soft[expect_count]
        );
        expect_count++;
      end else if (kind == "W") begin
        code = $fscanf(file, "%d %h", word0, word1);
        expect_status[word0] = word1;
      end else begin
        code = $fscanf(file, "%d %d %d %d", expect_drops, expect_flushed, expect_lost, expect_jobs);
      end
    end
    $fclose(file);
  endtask

  // link and commits, driven after each rising edge
  task automatic drive_events();
    int next = 0;
    longint reset_end = -1;
    forever begin
      @(posedge clk);
      #0.1;
      symbols.valid = 1'b0;
      symbols.item  = '0;
      commit_valid  = 1'b0;
      if (cycle == reset_end) rst_n = 1'b1;
      while (next < event_count && event_cycle[next] == cycle) begin
        if (event_kind[next] == "X") begin
          // a core reset of three cycles, which also clears the register unit
          rst_n = 1'b0;
          reset_end = cycle + 3;
          for (int stream = 0; stream < Streams; stream++) begin
            stream_cfg[stream] = '0;
            stream_region[stream] = '0;
          end
        end else if (event_kind[next] == "S") begin
          symbols.valid = 1'b1;
          symbols.item.ch = CH_W'(event_a[next]);
          symbols.item.lobe = event_b[next][0];
          symbols.item.gen = GEN_W'(event_c[next]);
          symbols.item.polarity = event_d[next][0];
          symbols.item.sec_idx = SEC_IDX_W'(event_e[next]);
          symbols.item.index = SCOUNT_W'(event_index[next]);
          symbols.item.value = SYM_SUM_W'(event_value[next]);
        end else if (event_kind[next] == "F") begin
          symbols.valid = 1'b1;
          symbols.item.flush = 1'b1;
          symbols.item.ch = CH_W'(event_a[next]);
          symbols.item.gen = GEN_W'(event_c[next]);
        end else begin
          commit_valid = 1'b1;
          commit_stream = DEC_STREAM_W'(event_a[next]);
          stream_cfg[event_a[next]] = '0;
          stream_cfg[event_a[next]].enable = event_b[next][0];
          stream_cfg[event_a[next]].format = DEC_FORMAT_W'(event_c[next]);
          stream_region[event_a[next]] = '0;
          stream_region[event_a[next]].base = DEC_WORD_ADDR_W'(event_d[next]);
          stream_region[event_a[next]].size = DEC_REGION_SIZE_W'(event_e[next]);
        end
        next++;
      end
    end
  endtask

  function automatic bit consumer_on(longint now);
    for (int index = 0; index < release_count; index++) begin
      if (now >= release_start[index] && now < release_end[index]) return 1'b1;
    end
    return release_count == 0;
  endfunction

  // job unit: take a job, read its frame and compare the soft values
  task automatic consume();
    dec_job_t held;
    int number;
    int region_start;
    int region_symbols;
    int offset;
    int words;
    int word_list[FrameMax/64+2];
    logic [DEC_WORD_W-1:0] data[FrameMax/64+2];
    int sent;
    int received;
    bit aborted;
    forever begin
      @(posedge clk);
      #0.1;
      job_ready = consumer_on(cycle) && job_valid;
      @(posedge clk);
      if (!(job_valid && job_ready)) begin
        #0.1;
        job_ready = 1'b0;
        continue;
      end
      held = job;
      #0.1;
      job_ready = 1'b0;
      number = taken;
      taken++;
      if (number >= expect_count) begin
        fail($sformatf("job %0d beyond the %0d expected", number, expect_count));
        continue;
      end
      if (held.stream != expect_stream[number] || held.start != expect_start[number] ||
          held.frame != expect_frame[number] || held.inverted != expect_inverted[number][0] ||
          held.polarity != expect_polarity[number][0] ||
          held.pattern_missed != expect_missed[number][0] ||
          held.last_index != SCOUNT_W'(expect_index[number]) ||
          held.gen != GEN_W'(expect_gen[number]) ||
          held.region.base != DEC_WORD_ADDR_W'(expect_base[number]) ||
          held.region.size != DEC_REGION_SIZE_W'(expect_size[number])) begin
        fail($sformatf(
             {
               "job %0d: stream %0d start %0d frame %0d inv %0d pol %0d missed %0d ",
               "index %h gen %0d, expected stream %0d start %0d frame %0d inv %0d ",
               "pol %0d missed %0d index %h gen %0d"
             },
             number,
             held.stream,
             held.start,
             held.frame,
             held.inverted,
             held.polarity,
             held.pattern_missed,
             held.last_index,
             held.gen,
             expect_stream[number],
             expect_start[number],
             expect_frame[number],
             expect_inverted[number],
             expect_polarity[number],
             expect_missed[number],
             expect_index[number],
             expect_gen[number]
             ));
      end
      if ((held.stream < Channels && (held.ch != held.stream || held.lobe != 1'b0)) ||
          (held.stream >= Channels &&
           (held.ch != held.stream - E5Channels || held.lobe != 1'b1))) begin
        fail($sformatf(
             "job %0d: channel %0d lobe %0d for stream %0d", number, held.ch, held.lobe, held.stream
             ));
      end

      // words of the frame, in order and wrapped in the region
      region_start = 64 * int'(held.region.base);
      region_symbols = 64 * int'(held.region.size);
      offset = int'(held.start) - region_start;
      words = 0;
      for (int symbol = 0; symbol < expect_length[number]; symbol++) begin
        int word = (region_start + (offset + symbol) % region_symbols) / 64;
        if (words == 0 || word_list[words-1] != word) begin
          word_list[words] = word;
          words++;
        end
      end
      sent = 0;
      received = 0;
      aborted = 1'b0;
      while (received < words && !aborted) begin
        mem_rd_valid = sent < words;
        mem_rd_addr  = DEC_WORD_ADDR_W'(word_list[sent<words?sent : 0]);
        @(posedge clk);
        if (job_abort) aborted = 1'b1;
        if (mem_rd_valid && mem_rd_ready) sent++;
        if (mem_rd_data_valid) begin
          data[received] = mem_rd_data;
          received++;
        end
        #0.1;
      end
      mem_rd_valid = 1'b0;
      if (aborted) begin
        aborts++;
        fail($sformatf("job %0d aborted in its copy", number));
        continue;
      end
      begin
        int word_number = 0;
        string got = "";
        for (int symbol = 0; symbol < expect_length[number]; symbol++) begin
          int address = region_start + (offset + symbol) % region_symbols;
          if (symbol > 0 && address % 64 == 0) word_number++;
          got = {got, $sformatf("%h", data[word_number][4*(address%64)+:4])};
        end
        if (got != expect_soft[number]) begin
          fail($sformatf("job %0d soft values %s, expected %s", number, got, expect_soft[number]));
        end
      end
      job_copied = 1'b1;
      @(posedge clk);
      #0.1;
      job_copied = 1'b0;
    end
  endtask

  // events and the link FIFO's use
  always @(posedge clk) begin
    if (!rst_n) begin
      drops   <= 0;
      flushed <= 0;
      lost    <= 0;
    end else begin
      drops   <= drops + int'(ev_drop);
      flushed <= flushed + int'(ev_flushed);
      lost    <= lost + int'(ev_lost);
      if (int'(u_front.fifo_count_q) > fifo_peak) fifo_peak <= int'(u_front.fifo_count_q);
    end
  end

  // cycles from a flush item of an E5 channel to the state write of its lobe 1 symbol
  longint burst_begin = -1;
  int burst_stream = 0;
  always @(posedge clk) begin
    if (symbols.valid && symbols.item.flush && symbols.item.ch >= CH_W'(L1Channels) &&
        stream_cfg[int'(symbols.item.ch)+E5Channels].enable &&
        stream_cfg[int'(symbols.item.ch)].enable) begin
      burst_begin  <= cycle;
      burst_stream <= int'(symbols.item.ch) + E5Channels;
    end
    if (burst_begin >= 0 && u_front.p3_q.active &&
        u_front.p3_q.op.stream == DEC_STREAM_W'(burst_stream)) begin
      if (int'(cycle - burst_begin) + 1 > burst_peak) burst_peak <= int'(cycle - burst_begin) + 1;
      burst_begin <= -1;
    end
  end

  initial begin
    string  dir;
    longint last;
    if (!$value$plusargs("CASE_DIR=%s", dir)) dir = "cases";
    for (int stream = 0; stream < Streams; stream++) begin
      stream_cfg[stream] = '0;
      stream_region[stream] = '0;
    end
    for (int format = 0; format < DEC_FORMATS; format++) formats[format] = '0;
    symbols.valid = 1'b0;
    symbols.item  = '0;
    read_cases(dir);
    last = event_cycle[event_count-1];
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    fork
      drive_events();
      consume();
    join_none
    wait (cycle > last + 400 && (taken >= expect_count || cycle > last + 200000));
    repeat (200) @(posedge clk);

    // status words
    for (int stream = 0; stream < Streams; stream++) begin
      #0.1;
      status_stream = DEC_STREAM_W'(stream);
      @(posedge clk);
      @(posedge clk);
      if (status_word != 32'(expect_status[stream])) begin
        fail($sformatf(
             "status of stream %0d is %h, expected %h", stream, status_word, expect_status[stream]
             ));
      end
    end

    if (taken != expect_count) fail($sformatf("%0d jobs, expected %0d", taken, expect_count));
    if (drops != expect_drops) fail($sformatf("%0d drops, expected %0d", drops, expect_drops));
    if (flushed != expect_flushed) begin
      fail($sformatf("%0d flushed, expected %0d", flushed, expect_flushed));
    end
    if (lost != expect_lost) fail($sformatf("%0d lost, expected %0d", lost, expect_lost));
    $display("dec_front: %0d jobs, %0d drops, %0d flushed, %0d lost, link FIFO peak %0d", taken,
             drops, flushed, lost, fifo_peak);
    if (burst_peak > 0) $display("dec_front: flush and two symbols done in %0d cycles", burst_peak);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
