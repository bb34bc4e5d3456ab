module tb_combloop;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;

  localparam int Lanes = 8;
  localparam int Channels = MAX_CHANNELS;
  localparam int RecordBits = DUMP_BEATS * BEAT_W;
  localparam int BoundaryCycles = 8184;
  localparam int L1Channels = 48;
  localparam int BurstBoundCycles = 67 + 20 * Lanes;
  localparam int DumpPeriodCycles = 32;

  typedef logic [$bits(dump_t)-1:0] dump_bits_t;
  typedef logic [$bits(nco_update_t)-1:0] update_bits_t;
  typedef logic [RecordBits-1:0] record_bits_t;
  typedef logic [$bits(disc_t)-1:0] disc_bits_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  rb_dump_if dump_port[Lanes] ();
  rb_disc_if disc_link ();
  rb_record_if record_port ();
  rb_nco_update_if update_port ();
  rb_init_if init_port ();
  rb_reg_if comb_regs ();
  rb_reg_if loop_regs ();
  e5_mode_t e5_mode;
  logic irq_lock;
  logic irq_coast_timeout;
  logic [SYNC_TOL_W-1:0] sync_tol_signed;
  logic [SYNC_TOL_W-1:0] sync_tol_magnitude;

  rb_comb #(
      .LANES      (Lanes),
      .L1_CHANNELS(L1Channels)
  ) u_comb (
      .clk               (clk),
      .rst_n             (rst_n),
      .dump              (dump_port),
      .disc              (disc_link),
      .record            (record_port),
      .regs              (comb_regs),
      .e5_mode           (e5_mode),
      .sync_tol_signed   (sync_tol_signed),
      .sync_tol_magnitude(sync_tol_magnitude)
  );

  rb_loop u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .disc             (disc_link),
      .update           (update_port),
      .init             (init_port),
      .regs             (loop_regs),
      .irq_lock         (irq_lock),
      .irq_coast_timeout(irq_coast_timeout)
  );

  assign loop_regs.req_valid = 1'b0;
  assign loop_regs.req_write = 1'b0;
  assign loop_regs.req_addr  = '0;
  assign loop_regs.req_wdata = '0;
  assign loop_regs.req_wstrb = '0;

  // case files
  string case_dir;
  int event_count;
  int init_count;
  int dump_count;
  int mode;
  int file_dump_bits;
  int file_update_bits;
  int file_disc_bits;
  int case_e5_mode;
  int case_sideband_cal;
  logic [31:0] case_cn0_ctl = 32'h0000_0004;
  logic [31:0] events[];
  logic [CH_W+GEN_W+63:0] init_request[];
  update_bits_t init_update[];
  dump_bits_t dump_value[];
  record_bits_t dump_record[];
  update_bits_t dump_update[];
  disc_bits_t dump_disc[];

  int errors = 0;
  int beat_index = 0;
  bit resetting = 1'b0;
  int resets = 0;
  int reset_delay = 150;
  bit pushed[];
  bit record_done[];
  bit update_done[];
  bit dropped[];
  int records_seen = 0;
  int updates_seen = 0;
  int max_latency = 0;
  int record_stall = 0;
  int update_stall = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic load_case();
    int fd;
    int count;
    string path;
    logic [CH_W+GEN_W+63:0] request_word;
    update_bits_t update_word;
    dump_bits_t dump_word;
    record_bits_t record_word;
    disc_bits_t disc_word;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    void'($value$plusargs("RECORD_STALL=%d", record_stall));
    void'($value$plusargs("UPDATE_STALL=%d", update_stall));
    void'($value$plusargs("RESET_DELAY=%d", reset_delay));

    path = {case_dir, "/counts.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    count = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d",
        event_count,
        init_count,
        dump_count,
        mode,
        file_dump_bits,
        file_update_bits,
        file_disc_bits,
        case_e5_mode,
        case_sideband_cal
    );
    $fclose(fd);
    if (count != 9) $fatal(1, "bad %s", path);
    if (file_dump_bits != $bits(
            dump_t
        ) || file_update_bits != $bits(
            nco_update_t
        ) || file_disc_bits != $bits(
            disc_t
        )) begin
      $fatal(1, "case widths %0d %0d %0d, design %0d %0d %0d", file_dump_bits, file_update_bits,
             file_disc_bits, $bits(dump_t), $bits(nco_update_t), $bits(disc_t));
    end

    // a case may set COMB_CN0, else it keeps its reset value
    fd = $fopen({case_dir, "/cn0_ctl.hex"}, "r");
    if (fd != 0) begin
      if ($fscanf(fd, "%h", case_cn0_ctl) != 1) $fatal(1, "bad cn0_ctl.hex");
      $fclose(fd);
    end

    events = new[event_count];
    fd = $fopen({case_dir, "/events.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open events");
    foreach (events[index]) begin
      if ($fscanf(fd, "%h", events[index]) != 1) $fatal(1, "short events file");
    end
    $fclose(fd);

    init_request = new[init_count];
    init_update = new[init_count];
    // wide values are scanned into plain variables and then copied, because one simulator leaves
    // a dynamic array element wider than 64 bits unwritten when it is the target of $fscanf
    fd = $fopen({case_dir, "/inits.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open inits");
    foreach (init_request[index]) begin
      if ($fscanf(fd, "%h %h", request_word, update_word) != 2) $fatal(1, "short inits file");
      init_request[index] = request_word;
      init_update[index]  = update_word;
    end
    $fclose(fd);

    pushed = new[dump_count];
    record_done = new[dump_count];
    update_done = new[dump_count];
    dropped = new[dump_count];
    foreach (pushed[index]) begin
      pushed[index] = 1'b0;
      record_done[index] = 1'b0;
      update_done[index] = 1'b0;
      dropped[index] = 1'b0;
    end
    dump_value = new[dump_count];
    dump_record = new[dump_count];
    dump_update = new[dump_count];
    dump_disc = new[dump_count];
    fd = $fopen({case_dir, "/dumps.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open dumps");
    foreach (dump_value[index]) begin
      if ($fscanf(fd, "%h %h %h %h", dump_word, record_word, update_word, disc_word) != 4) begin
        $fatal(1, "short dumps file");
      end
      dump_value[index]  = dump_word;
      dump_record[index] = record_word;
      dump_update[index] = update_word;
      dump_disc[index]   = disc_word;
    end
    $fclose(fd);
  endtask

  // channel bookkeeping
  int lane_queue[Lanes][$];
  int channel_queue[Channels][$];
  int record_expect[Channels][$];
  int disc_expect[Channels][$];
  bit outstanding[Channels];
  update_bits_t update_expect[Channels];
  longint offered_at[Channels];
  bit expect_dump[Channels];

  function automatic int dump_channel(input int index);
    dump_t value;
    value = dump_t'(dump_value[index]);
    return int'(value.ch);
  endfunction

  function automatic bit idle();
    for (int lane = 0; lane < Lanes; lane++) if (lane_queue[lane].size() != 0) return 0;
    for (int ch = 0; ch < Channels; ch++) if (outstanding[ch]) return 0;
    return 1;
  endfunction

  logic [Lanes-1:0] lane_ready_bits;

  // lane drivers
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign lane_ready_bits[lane] = dump_port[lane].ready;

    initial begin
      dump_port[lane].valid = 1'b0;
      dump_port[lane].dump  = dump_t'($urandom());
      forever begin
        int index;
        int ch;
        @(posedge clk);
        if (!rst_n || resetting || lane_queue[lane].size() == 0) continue;
        index = lane_queue[lane][0];
        ch = dump_channel(index);
        if (outstanding[ch] || channel_queue[ch][0] != index) continue;
        outstanding[ch]   = 1'b1;
        expect_dump[ch]   = 1'b1;
        update_expect[ch] = dump_update[index];
        record_expect[ch].push_back(index);
        disc_expect[ch].push_back(index);
        offered_at[ch] = cycle;
        dump_port[lane].valid <= 1'b1;
        dump_port[lane].dump  <= dump_t'(dump_value[index]);
        do @(posedge clk); while (!dump_port[lane].ready && !resetting);
        dump_port[lane].valid <= 1'b0;
        if (!resetting) void'(lane_queue[lane].pop_front());
      end
    end
  end

  // event dispatcher
  longint phase_start;
  int phase_dumps;

  // start requests
  logic [CH_W+GEN_W+63:0] init_queue[$];
  int inits_asked = 0;
  int inits_taken = 0;

  // One process drives the start port and clears it before it presents the next request,
  // because one simulator commits two nonblocking writes of one step in source order, not in
  // the order run. Back-to-back requests are kept this way.
  initial begin
    forever begin
      init_port.valid <= 1'b0;
      wait (init_queue.size() != 0);
      init_port.valid <= 1'b1;
      init_port.ch <= init_queue[0][CH_W+GEN_W+63-:CH_W];
      init_port.gen <= init_queue[0][GEN_W+63-:GEN_W];
      init_port.carr_rate <= init_queue[0][63:32];
      init_port.code_rate <= init_queue[0][31:0];
      do @(posedge clk); while (!init_port.ready);
      void'(init_queue.pop_front());
      inits_taken++;
    end
  end

  task automatic drive_init(input int index);
    logic [CH_W+GEN_W+63:0] request;
    int ch;
    int ticket;
    request = init_request[index];
    ch = int'(request[CH_W+GEN_W+63-:CH_W]);
    while (outstanding[ch] || channel_queue[ch].size() != 0) @(posedge clk);
    outstanding[ch] = 1'b1;
    expect_dump[ch] = 1'b0;
    update_expect[ch] = init_update[index];
    ticket = inits_asked;
    inits_asked++;
    init_queue.push_back(request);
    wait (inits_taken > ticket);
  endtask

  // core reset in mid-traffic; the dumps not yet answered are dropped
  task automatic do_reset();
    repeat (reset_delay) @(posedge clk);
    resetting = 1'b1;
    rst_n <= 1'b0;
    resets++;
    repeat (6) @(posedge clk);
    for (int index = 0; index < dump_count; index++) begin
      if (pushed[index] && !(record_done[index] && update_done[index])) dropped[index] = 1'b1;
    end
    for (int lane = 0; lane < Lanes; lane++) lane_queue[lane].delete();
    for (int ch = 0; ch < Channels; ch++) begin
      channel_queue[ch].delete();
      record_expect[ch].delete();
      disc_expect[ch].delete();
      outstanding[ch] = 1'b0;
    end
    beat_index = 0;
    resetting  = 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    setup_registers();
  endtask

  // combiner register bus
  task automatic reg_access(input logic write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic error);
    comb_regs.req_valid <= 1'b1;
    comb_regs.req_write <= write;
    comb_regs.req_addr  <= addr;
    comb_regs.req_wdata <= wdata;
    comb_regs.req_wstrb <= 4'hf;
    do @(posedge clk); while (!comb_regs.req_ready);
    comb_regs.req_valid <= 1'b0;
    do @(posedge clk); while (!comb_regs.resp_valid);
    rdata = comb_regs.resp_rdata;
    error = comb_regs.resp_err;
  endtask

  task automatic setup_registers();
    logic [31:0] rdata;
    logic error;
    reg_access(1'b0, '0, '0, rdata, error);
    if (error || rdata != 0) fail($sformatf("SB_CAL after reset %h error %0d", rdata, error));
    reg_access(1'b1, '0, 32'hffff0000 | 32'(case_sideband_cal), rdata, error);
    if (error) fail("SB_CAL write refused");
    reg_access(1'b0, '0, '0, rdata, error);
    if (error || rdata != 32'(case_sideband_cal)) begin
      fail($sformatf("SB_CAL read %h, expected %h", rdata, case_sideband_cal));
    end
    reg_access(1'b0, 16'h0002, '0, rdata, error);
    if (error || rdata != 32'h0000_0004) fail($sformatf("COMB_CN0 after reset %h", rdata));
    reg_access(1'b1, 16'h0002, 32'hffff_ffff, rdata, error);
    reg_access(1'b0, 16'h0002, '0, rdata, error);
    if (error || rdata != 32'h0000_ff0f) fail($sformatf("COMB_CN0 read %h", rdata));
    reg_access(1'b1, 16'h0002, case_cn0_ctl, rdata, error);
    reg_access(1'b1, 16'h0003, 32'h1234, rdata, error);
    if (!error) fail("unmapped combiner register write answered without error");
    reg_access(1'b0, 16'h0040, '0, rdata, error);
    if (!error) fail("unmapped combiner register read answered without error");
    reg_access(1'b0, 16'h0001, '0, rdata, error);
    if (error || rdata != 32'h0000_5040) fail($sformatf("SYNC_SEARCH after reset %h", rdata));
    if (sync_tol_signed != 8'd64 || sync_tol_magnitude != 8'd80) begin
      fail("SYNC_SEARCH reset values not at the outputs");
    end
    reg_access(1'b1, 16'h0001, 32'hffff_a5c3, rdata, error);
    reg_access(1'b0, 16'h0001, '0, rdata, error);
    if (error || rdata != 32'h0000_a5c3) fail($sformatf("SYNC_SEARCH read %h", rdata));
    if (sync_tol_signed != 8'hc3 || sync_tol_magnitude != 8'ha5) begin
      fail("SYNC_SEARCH fields not at the outputs");
    end
    reg_access(1'b1, 16'h0001, 32'h0000_5040, rdata, error);
  endtask

  // nothing leaves the design while it is in reset
  always @(posedge clk) begin
    if (!rst_n && (record_port.valid || update_port.valid || disc_link.valid ||
                   init_port.ready)) begin
      fail("activity during reset");
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!rst_n && lane_ready_bits[lane]) fail("dump taken during reset");
    end
  end

  task automatic wait_idle();
    while (!idle()) @(posedge clk);
  endtask

  task automatic run_events();
    phase_start = cycle;
    phase_dumps = 0;
    foreach (events[index]) begin
      logic [3:0] kind;
      logic [3:0] lane;
      int item;
      kind = events[index][31:28];
      lane = events[index][27:24];
      item = int'(events[index][23:0]);
      case (kind)
        4'd0: drive_init(item);
        4'd1: begin
          channel_queue[dump_channel(item)].push_back(item);
          pushed[item] = 1'b1;
          lane_queue[int'(lane)%Lanes].push_back(item);
          phase_dumps++;
        end
        4'd3: do_reset();
        default: begin
          wait_idle();
          check_phase();
          phase_start = cycle;
          phase_dumps = 0;
        end
      endcase
    end
    wait_idle();
    check_phase();
  endtask

  // burst and sustained bounds
  task automatic check_phase();
    longint spent;
    spent = cycle - phase_start;
    if (phase_dumps == 0) return;
    if (mode == 1 && spent > BurstBoundCycles) begin
      fail($sformatf(
           "burst of %0d dumps took %0d cycles, bound %0d", phase_dumps, spent, BurstBoundCycles));
    end
    if (mode == 2 && spent > longint'(phase_dumps) * DumpPeriodCycles) begin
      fail($sformatf(
           "%0d dumps took %0d cycles, over one per %0d", phase_dumps, spent, DumpPeriodCycles));
    end
    $display("phase: %0d dumps in %0d cycles", phase_dumps, spent);
  endtask

  // record monitor
  record_bits_t beats;

  always @(posedge clk) begin
    record_port.ready <= ($urandom_range(99) >= record_stall);
    if (rst_n && !resetting && record_port.valid && record_port.ready) begin
      beats[beat_index*BEAT_W+:BEAT_W] = record_port.data;
      if (record_port.ring != RING_DUMP) fail("record on the wrong ring");
      if (record_port.last != (beat_index == DUMP_BEATS - 1)) fail("record last misplaced");
      beat_index++;
      if (record_port.last) begin
        rec_header_t header;
        int ch;
        header = rec_header_t'(beats[63:0]);
        ch = int'(header.ch);
        beat_index = 0;
        records_seen++;
        if (record_expect[ch].size() == 0) begin
          fail($sformatf("unexpected record of channel %0d", ch));
        end else begin
          int index;
          index = record_expect[ch].pop_front();
          record_done[index] = 1'b1;
          if (beats !== dump_record[index]) begin
            for (int beat = 0; beat < DUMP_BEATS; beat++) begin
              if (beats[beat*BEAT_W+:BEAT_W] !== dump_record[index][beat*BEAT_W+:BEAT_W]) begin
                fail($sformatf(
                     "dump %0d ch %0d beat %0d: got %h expected %h",
                     index,
                     ch,
                     beat,
                     beats[beat*BEAT_W+:BEAT_W],
                     dump_record[index][beat*BEAT_W+:BEAT_W]
                     ));
              end
            end
          end
        end
      end
    end
  end

  // discriminator set monitor
  // the reference forms neither the per-lobe data terms nor the data indices, so they are left
  // out of the comparison
  function automatic disc_t comparable(input disc_t value);
    disc_t result;
    result = value;
    result.data_idx = '0;
    result.sym_dp0 = '0;
    result.sym_dp1 = '0;
    return result;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !resetting && disc_link.valid && disc_link.ready) begin
      int ch;
      ch = int'(disc_link.disc.ch);
      if (disc_expect[ch].size() == 0) begin
        fail($sformatf("unexpected discriminator set of channel %0d", ch));
      end else begin
        int index;
        disc_t got;
        disc_t want;
        index = disc_expect[ch].pop_front();
        got   = comparable(disc_link.disc);
        want  = comparable(dump_disc[index]);
        if (got !== want) begin
          fail(
              $sformatf(
              "dump %0d ch %0d set: got %h expected %h", index, ch, disc_link.disc, dump_disc[index]
              ));
        end
      end
    end
  end

  // update monitor
  always @(posedge clk) begin
    update_port.ready <= ($urandom_range(99) >= update_stall);
    if (rst_n && !resetting && update_port.valid && update_port.ready) begin
      int ch;
      ch = int'(update_port.update.ch);
      updates_seen++;
      if (!outstanding[ch]) begin
        fail($sformatf("unexpected update of channel %0d", ch));
      end else begin
        if (update_bits_t'(update_port.update) !== update_expect[ch]) begin
          fail($sformatf(
               "update ch %0d: got %h expected %h", ch, update_port.update, update_expect[ch]));
        end
        if (expect_dump[ch]) begin
          int latency;
          latency = int'(cycle - offered_at[ch]);
          if (latency > max_latency) max_latency = latency;
          if (latency > BoundaryCycles) fail($sformatf("update after %0d cycles", latency));
          update_done[channel_queue[ch].pop_front()] = 1'b1;
        end
        outstanding[ch] = 1'b0;
      end
    end
  end

  // watchdog
  initial begin
    longint limit;
    limit = 2000000;
    void'($value$plusargs("WATCHDOG=%d", limit));
    wait (cycle > limit);
    $fatal(1, "watchdog after %0d cycles", limit);
  end

  initial begin
    init_port.ch = '0;
    init_port.gen = '0;
    init_port.carr_rate = '0;
    init_port.code_rate = '0;
    comb_regs.req_valid = 1'b0;
    comb_regs.req_write = 1'b0;
    comb_regs.req_addr = '0;
    comb_regs.req_wdata = '0;
    comb_regs.req_wstrb = '0;
    // every flag is cleared here, because a simulator may start even two-state variables at random
    for (int ch = 0; ch < Channels; ch++) begin
      outstanding[ch] = 1'b0;
      expect_dump[ch] = 1'b0;
      offered_at[ch]  = 0;
    end
    load_case();
    e5_mode = e5_mode_t'(case_e5_mode);
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    setup_registers();
    run_events();
    repeat (20) @(posedge clk);
    for (int ch = 0; ch < Channels; ch++) begin
      if (record_expect[ch].size() != 0) fail($sformatf("channel %0d records missing", ch));
    end
    $display("records %0d, updates %0d, longest boundary to update %0d cycles", records_seen,
             updates_seen, max_latency);
    for (int index = 0; index < dump_count; index++) begin
      if (!dropped[index] && !(record_done[index] && update_done[index])) begin
        fail($sformatf("dump %0d never answered", index));
      end
    end
    if (errors == 0 && (resets != 0 || (records_seen == dump_count &&
                                        updates_seen == dump_count + init_count))) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
