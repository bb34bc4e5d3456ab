module tb_ring;
  import rb_pkg::*;

  localparam int unsigned LANES = 4;
  localparam int unsigned Ports = LANES + 1;
  localparam int unsigned SnapPort = LANES;
  localparam realtime FeHalfPeriod = 6.109ns;
  localparam realtime CoreHalfPeriod = 1.222ns;
  localparam longint unsigned WatchdogCycles = 1_500_000;
  localparam int unsigned SettleCycles = 3000;
  localparam int unsigned LagLimit = 160;

  typedef struct {
    longint unsigned tick;
    logic [7:0] sample;
  } ref_sample_t;

  typedef struct {
    bit bound;
    int epoch;
    longint unsigned origin;
    int start;
    longint unsigned words;
  } run_t;

  typedef struct {
    stream_t stream;
    longint unsigned wpos;
  } request_t;

  // clocks and resets
  logic fe_clk = 1'b0;
  logic core_clk = 1'b0;
  logic fe_rst_n = 1'b0;
  logic core_rst_n = 1'b0;

  always #(FeHalfPeriod) fe_clk = ~fe_clk;
  always #(CoreHalfPeriod) core_clk = ~core_clk;

  // sample ports
  logic l1_valid;
  logic [SAMPLE_W-1:0] l1_i;
  logic [SAMPLE_W-1:0] l1_q;
  logic e5_valid;
  logic [SAMPLE_W-1:0] e5_i;
  logic [SAMPLE_W-1:0] e5_q;
  logic e5_sb;
  logic [7:0] agc_l1_gain;
  logic [7:0] agc_e5a_gain;
  logic [7:0] agc_e5b_gain;
  logic [TICK_W-1:0] fe_tick;

  // host side
  e5_mode_t cfg_e5_mode;
  logic cfg_req;
  e5_mode_t fe_e5_mode;
  logic fe_configured;
  logic [31:0] l1_drop_count;
  logic [31:0] e5_drop_count;
  logic [31:0] overrun_count;
  logic irq_overrun;

  // read ports
  logic [Ports-1:0] req_valid;
  logic [Ports-1:0] req_ready;
  stream_t req_stream[Ports];
  logic [WPOS_W-1:0] req_wpos[Ports];
  logic [Ports-1:0] resp_valid;
  logic [Ports-1:0] resp_overrun;
  logic [RING_WORD_W-1:0] resp_data[Ports];

  rb_group_if l1_group ();
  rb_group_if e5_group ();
  rb_ring_rd_if lane_rd[LANES] ();
  rb_ring_rd_if snap_rd ();
  rb_ring_status_if status ();

  // the intake's conditioning registers stay at their reset values here
  rb_reg_if intake_reg ();
  assign intake_reg.req_valid = 1'b0;
  assign intake_reg.req_write = 1'b0;
  assign intake_reg.req_addr  = '0;
  assign intake_reg.req_wdata = '0;
  assign intake_reg.req_wstrb = '0;

  rb_intake u_intake (
      .fe_clk       (fe_clk),
      .fe_rst_n     (fe_rst_n),
      .l1_valid     (l1_valid),
      .l1_i         (l1_i),
      .l1_q         (l1_q),
      .e5_valid     (e5_valid),
      .e5_i         (e5_i),
      .e5_q         (e5_q),
      .e5_sb        (e5_sb),
      .agc_l1_gain  (agc_l1_gain),
      .agc_e5a_gain (agc_e5a_gain),
      .agc_e5b_gain (agc_e5b_gain),
      .fe_tick      (fe_tick),
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .l1_group     (l1_group),
      .e5_group     (e5_group),
      .cfg_e5_mode  (cfg_e5_mode),
      .cfg_req      (cfg_req),
      .fe_e5_mode   (fe_e5_mode),
      .fe_configured(fe_configured),
      .l1_drop_count(l1_drop_count),
      .e5_drop_count(e5_drop_count),
      .reg_bus      (intake_reg)
  );

  rb_ring #(
      .LANES(LANES)
  ) u_ring (
      .clk          (core_clk),
      .rst_n        (core_rst_n),
      .l1_group     (l1_group),
      .e5_group     (e5_group),
      .lane_rd      (lane_rd),
      .snap_rd      (snap_rd),
      .status       (status),
      .overrun_count(overrun_count),
      .irq_overrun  (irq_overrun)
  );

  for (genvar port = 0; port < LANES; port++) begin : g_lane
    assign lane_rd[port].req_valid = req_valid[port];
    assign lane_rd[port].req_stream = req_stream[port];
    assign lane_rd[port].req_wpos = req_wpos[port];
    assign req_ready[port] = lane_rd[port].req_ready;
    assign resp_valid[port] = lane_rd[port].resp_valid;
    assign resp_overrun[port] = lane_rd[port].resp_overrun;
    assign resp_data[port] = lane_rd[port].resp_data;
  end

  assign snap_rd.req_valid = req_valid[SnapPort];
  assign snap_rd.req_stream = req_stream[SnapPort];
  assign snap_rd.req_wpos = req_wpos[SnapPort];
  assign req_ready[SnapPort] = snap_rd.req_ready;
  assign resp_valid[SnapPort] = snap_rd.resp_valid;
  assign resp_overrun[SnapPort] = snap_rd.resp_overrun;
  assign resp_data[SnapPort] = snap_rd.resp_data;

  // reference samples per front-end epoch parity, indexed by stream; the E5L and
  // E5U lists split every E5 sample by e5_sb, which is what a sideband run takes
  ref_sample_t ref_list[2][N_STREAMS][$];
  int fe_epoch = 0;
  longint unsigned tb_tick = 0;

  // stimulus controls
  int l1_percent = 50;
  int e5_percent = 100;
  bit drive_sideband = 1'b0;
  bit sb_next = 1'b0;
  int fe_reset_left = 6;
  int core_reset_left = 20;
  bit fe_first_sample = 1'b0;
  bit fe_released = 1'b0;
  bit reads_enabled = 1'b0;
  int lane_percent = 25;
  int snap_percent = 50;

  // results
  int errors = 0;
  longint unsigned checked_words = 0;
  longint unsigned checked_overruns = 0;
  longint unsigned overruns_since_reset = 0;
  int restarts[N_BANDS];
  longint unsigned core_cycles = 0;

  run_t run_now[N_STREAMS];
  run_t run_prev[N_STREAMS];
  request_t outstanding[Ports][$];
  longint unsigned snap_next_pos = 0;

  function automatic longint unsigned depth_of(stream_t stream);
    return (stream == STREAM_E5L || stream == STREAM_E5U) ? RING_WORDS / 2 : RING_WORDS;
  endfunction

  function automatic band_t band_of(stream_t stream);
    return stream == STREAM_L1 ? BAND_L1 : BAND_E5;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic int find_tick(int epoch, stream_t stream, longint unsigned tick);
    int low_index = 0;
    int high_index = ref_list[epoch%2][stream].size() - 1;
    while (low_index <= high_index) begin
      int middle = (low_index + high_index) / 2;
      if (ref_list[epoch%2][stream][middle].tick == tick) return middle;
      if (ref_list[epoch%2][stream][middle].tick < tick) low_index = middle + 1;
      else high_index = middle - 1;
    end
    return -1;
  endfunction

  // expected word from the reference, zero with overrun outside the window
  function automatic void expect_word(run_t run, stream_t stream, longint unsigned wpos,
                                      output logic [RING_WORD_W-1:0] data, output logic overrun);
    longint unsigned depth = depth_of(stream);
    longint unsigned lowest = run.words > depth ? run.words - depth : 0;
    data = '0;
    overrun = 1'b1;
    if (!run.bound || run.words < CHUNK_WORDS || wpos < lowest || wpos >= run.words) return;
    overrun = 1'b0;
    for (int k = 0; k < int'(WORD_SAMPLES); k++) begin
      longint unsigned index = run.start + WORD_SAMPLES * wpos + k;
      if (index >= ref_list[run.epoch%2][stream].size()) begin
        fail($sformatf("stream %0d word %0d is past the samples driven", stream, wpos));
        return;
      end
      data[8*k+:8] = ref_list[run.epoch%2][stream][index].sample;
    end
  endfunction

  // front-end side: record what the intake samples, then drive the next cycle
  always @(posedge fe_clk) begin
    if (fe_rst_n) begin
      if (l1_valid) ref_list[fe_epoch%2][STREAM_L1].push_back('{tb_tick, {l1_q, l1_i}});
      if (e5_valid) begin
        ref_list[fe_epoch%2][STREAM_E5].push_back('{tb_tick, {e5_q, e5_i}});
        ref_list[fe_epoch%2][e5_sb?STREAM_E5U : STREAM_E5L].push_back('{tb_tick, {e5_q, e5_i}});
      end
      tb_tick++;
    end else begin
      tb_tick = 0;
    end

    fe_first_sample = 1'b0;
    if (fe_reset_left > 0) begin
      fe_reset_left--;
      fe_rst_n <= 1'b0;
      if (fe_reset_left == 0) begin
        fe_rst_n <= 1'b1;
        fe_epoch++;
        for (int stream = 0; stream < int'(N_STREAMS); stream++) begin
          ref_list[fe_epoch%2][stream].delete();
        end
        fe_first_sample = 1'b1;
        fe_released = 1'b1;
      end
    end

    l1_valid <= fe_first_sample || $urandom_range(99) < l1_percent;
    e5_valid <= fe_first_sample || $urandom_range(99) < e5_percent;
    l1_i <= SAMPLE_W'($urandom);
    l1_q <= SAMPLE_W'($urandom);
    e5_i <= SAMPLE_W'($urandom);
    e5_q <= SAMPLE_W'($urandom);
    if (drive_sideband) begin
      e5_sb <= sb_next;
      sb_next = !sb_next;
    end else begin
      e5_sb <= 1'(($urandom));
    end
  end

  // stream runs as the status port shows them in this cycle
  task automatic track_runs();
    for (int index = 0; index < int'(N_STREAMS); index++) begin
      stream_t stream = stream_t'(index);
      longint unsigned words = status.written[index] >> WORD_SAMPLES_LOG2;
      if (!status.running[index]) begin
        run_now[index].bound = 1'b0;
        run_now[index].words = 0;
        continue;
      end
      if (!run_now[index].bound || status.origin[index] != run_now[index].origin ||
          (status.restart[band_of(
              stream
          )] && words == 0)) begin
        int start = find_tick(fe_epoch, stream, status.origin[index]);
        if (start < 0) begin
          fail($sformatf(
               "stream %0d origin %0d is no sample of the stream", index, status.origin[index]));
        end
        if (status.origin[index] == 0) begin
          fail($sformatf("stream %0d starts at tick 0, taken before the front end opened", index));
        end
        run_now[index].bound  = 1'b1;
        run_now[index].epoch  = fe_epoch;
        run_now[index].origin = status.origin[index];
        run_now[index].start  = start < 0 ? 0 : start;
      end
      run_now[index].words = words;
      if (WORD_SAMPLES * words >
          ref_list[run_now[index].epoch%2][index].size() - run_now[index].start) begin
        fail($sformatf("stream %0d claims %0d words, more than driven", index, words));
      end
    end
  endtask

  // responses are judged with the runs of the previous cycle
  task automatic check_responses();
    for (int port = 0; port < int'(Ports); port++) begin
      if (!resp_valid[port]) continue;
      if (outstanding[port].size() == 0) begin
        fail($sformatf("port %0d: response without request", port));
        continue;
      end
      begin
        request_t request = outstanding[port].pop_front();
        logic [RING_WORD_W-1:0] data;
        logic overrun;
        expect_word(run_prev[request.stream], request.stream, request.wpos, data, overrun);
        if (resp_overrun[port] !== overrun || resp_data[port] !== data) begin
          fail($sformatf(
               "port %0d stream %0d word %0d: got overrun %0b data %h, expected %0b %h",
               port,
               request.stream,
               request.wpos,
               resp_overrun[port],
               resp_data[port],
               overrun,
               data
               ));
        end
        if (overrun) begin
          checked_overruns++;
          overruns_since_reset++;
        end else begin
          checked_words++;
        end
      end
    end
  endtask

  // pick a request from the counts of this cycle; only written positions are asked
  function automatic bit choose(int port, output stream_t stream, output longint unsigned wpos);
    longint unsigned words;
    longint unsigned depth;
    longint unsigned lowest;
    int pick;
    stream = stream_t'($urandom_range(N_STREAMS - 1));
    words  = status.written[stream] >> WORD_SAMPLES_LOG2;
    depth  = depth_of(stream);
    lowest = words > depth ? words - depth : 0;
    wpos   = 0;
    if (words < CHUNK_WORDS) return $urandom_range(15) == 0;
    pick = $urandom_range(15);
    if (port == int'(SnapPort) && pick > 2) begin
      if (snap_next_pos < lowest || snap_next_pos >= words) snap_next_pos = lowest;
      wpos = snap_next_pos;
      snap_next_pos++;
    end else if (pick == 0 && words > depth) begin
      wpos = lowest - longint'($urandom_range(lowest > 24 ? 24 : lowest - 1)) - 1;
      if (lowest == 0) wpos = 0;
    end else if (pick <= 2) begin
      wpos = lowest;
    end else begin
      wpos = lowest + $urandom_range(words - lowest - 1);
    end
    return 1'b1;
  endfunction

  task automatic issue(int port, bit force_request);
    stream_t stream;
    longint unsigned wpos;
    int percent = port == int'(SnapPort) ? snap_percent : lane_percent;
    if ((force_request || (reads_enabled && $urandom_range(
            99
        ) < percent)) && choose(
            port, stream, wpos
        )) begin
      req_valid[port]  <= 1'b1;
      req_stream[port] <= stream;
      req_wpos[port]   <= WPOS_W'(wpos);
    end else if (force_request) begin
      req_valid[port]  <= 1'b1;
      req_stream[port] <= STREAM_L1;
      req_wpos[port]   <= '0;
    end else begin
      req_valid[port] <= 1'b0;
    end
  endtask

  // core side: resets, monitor, scoreboard and requesters
  always @(posedge core_clk) begin
    bit release_now;
    core_cycles++;
    if (core_cycles > WatchdogCycles) $fatal(1, "watchdog: %0d core cycles", core_cycles);

    release_now = 1'b0;
    if (core_reset_left > 0) begin
      core_reset_left--;
      core_rst_n <= 1'b0;
      if (core_reset_left == 0) begin
        core_rst_n <= 1'b1;
        release_now = 1'b1;
      end
    end

    if (!core_rst_n) begin
      for (int port = 0; port < int'(Ports); port++) begin
        outstanding[port].delete();
        if (release_now) issue(port, 1'b1);
        else req_valid[port] <= 1'b0;
      end
      for (int stream = 0; stream < int'(N_STREAMS); stream++) begin
        run_now[stream].bound  = 1'b0;
        run_prev[stream].bound = 1'b0;
      end
      overruns_since_reset = 0;
    end else begin
      for (int band = 0; band < int'(N_BANDS); band++) restarts[band] += int'(status.restart[band]);
      track_runs();
      check_responses();
      run_prev = run_now;

      for (int port = 0; port < int'(Ports); port++) begin
        if (req_valid[port] && req_ready[port]) begin
          outstanding[port].push_back('{req_stream[port], longint'(req_wpos[port])});
        end
        if (!req_valid[port] || req_ready[port]) issue(port, fe_released);
      end
      fe_released = 1'b0;
    end
  end

  // host tasks
  task automatic wait_core(int cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  task automatic wait_configured();
    int waited = 0;
    while (!(core_rst_n && fe_configured)) begin
      @(posedge core_clk);
      waited++;
      if (waited > 20000) $fatal(1, "front end never acknowledged its configuration");
    end
  endtask

  task automatic set_mode(e5_mode_t mode);
    @(posedge core_clk);
    cfg_req <= 1'b1;
    cfg_e5_mode <= mode;
    @(posedge core_clk);
    cfg_req <= 1'b0;
    drive_sideband = mode == E5_SIDEBAND;
    wait_core(2);
    wait_configured();
    if (fe_e5_mode != mode) begin
      fail($sformatf("front end reports mode %0d after request %0d", fe_e5_mode, mode));
    end
    wait_core(SettleCycles);
  endtask

  task automatic core_reset(int cycles);
    core_reset_left = cycles;
    wait (core_reset_left == 0);
    wait_core(1);
  endtask

  task automatic fe_reset(int cycles);
    fe_reset_left = cycles;
    wait (fe_reset_left == 0);
    @(posedge fe_clk);
  endtask

  // in steady traffic no stream restarts and none falls behind the samples driven
  task automatic steady(int cycles, bit expect_no_drops);
    int restarts_before[N_BANDS];
    logic [31:0] l1_drops_before = l1_drop_count;
    logic [31:0] e5_drops_before = e5_drop_count;
    restarts_before = restarts;
    wait_core(cycles);
    for (int band = 0; band < int'(N_BANDS); band++) begin
      if (restarts[band] != restarts_before[band]) begin
        fail($sformatf(
             "band %0d restarted %0d times in steady traffic",
             band,
             restarts[band] - restarts_before[band]
             ));
      end
    end
    if (expect_no_drops && (l1_drop_count != l1_drops_before || e5_drop_count != e5_drops_before))
    begin
      fail("samples were dropped in steady traffic");
    end
    for (int stream = 0; stream < int'(N_STREAMS); stream++) begin
      if (run_now[stream].bound) begin
        longint unsigned driven =
            ref_list[run_now[stream].epoch%2][stream].size() - run_now[stream].start;
        longint unsigned written = WORD_SAMPLES * run_now[stream].words;
        if (driven - written > LagLimit) begin
          fail($sformatf("stream %0d wrote %0d of %0d samples driven", stream, written, driven));
        end
      end
    end
  endtask

  task automatic expect_streams(e5_mode_t mode);
    bit sideband = mode == E5_SIDEBAND;
    if (!status.running[STREAM_L1]) fail("L1 stream is not running");
    if (status.e5_mode != mode)
      fail($sformatf("ring E5 mode %0d, expected %0d", status.e5_mode, mode));
    if (status.running[STREAM_E5] == sideband) fail("E5 full-band stream in the wrong state");
    if (status.running[STREAM_E5L] != sideband || status.running[STREAM_E5U] != sideband) begin
      fail("E5 sideband streams in the wrong state");
    end
  endtask

  task automatic check_overrun_count();
    reads_enabled = 1'b0;
    wait_core(12);
    if (overrun_count != 32'(overruns_since_reset)) begin
      fail($sformatf(
           "overrun count %0d, responses with overrun %0d", overrun_count, overruns_since_reset));
    end
  endtask

  // scenarios
  task automatic scenario_full_band();
    reads_enabled = 1'b1;
    steady(SettleCycles, 1'b1);
    steady(110000, 1'b1);
    expect_streams(E5_FULL_BAND);
    if (checked_overruns == 0) fail("no read met an overwritten word");
  endtask

  task automatic scenario_sideband();
    reads_enabled = 1'b1;
    steady(SettleCycles, 1'b1);
    set_mode(E5_SIDEBAND);
    expect_streams(E5_SIDEBAND);
    steady(100000, 1'b1);
    expect_streams(E5_SIDEBAND);
    set_mode(E5_FULL_BAND);
    expect_streams(E5_FULL_BAND);
    steady(20000, 1'b1);
    if (checked_overruns == 0) fail("no read met an overwritten word");
  endtask

  task automatic scenario_resets();
    logic [31:0] l1_drops_before;
    logic [31:0] e5_drops_before;
    reads_enabled = 1'b1;
    steady(30000, 1'b1);
    set_mode(E5_SIDEBAND);
    steady(20000, 1'b1);

    // core reset alone: settings return to full band, samples meanwhile are dropped
    l1_drops_before = l1_drop_count;
    e5_drops_before = e5_drop_count;
    core_reset(150 + $urandom_range(200));
    wait_configured();
    drive_sideband = 1'b0;
    wait_core(SettleCycles);
    if (fe_e5_mode != E5_FULL_BAND) fail("front end kept its mode across a core reset");
    if (l1_drop_count == l1_drops_before || e5_drop_count == e5_drops_before) begin
      fail("no sample counted as dropped during the core reset");
    end
    if ((l1_drop_count - l1_drops_before) % GROUP_SAMPLES != 0) begin
      fail("L1 drops during the core reset are not whole groups");
    end
    expect_streams(E5_FULL_BAND);
    steady(30000, 1'b1);
    set_mode(E5_SIDEBAND);
    steady(SettleCycles, 1'b1);

    // front-end reset alone: the core resends sideband mode and the streams restart
    fe_reset(4 + $urandom_range(20));
    wait_core(20);
    wait_configured();
    wait_core(SettleCycles);
    if (fe_e5_mode != E5_SIDEBAND) fail("front end lost the core's mode after its reset");
    if (l1_drop_count == 0 || e5_drop_count == 0) begin
      fail("the sample in the first cycle after the front-end reset was not counted");
    end
    expect_streams(E5_SIDEBAND);
    steady(40000, 1'b1);
  endtask

  initial begin
    string test_name;
    cfg_req = 1'b0;
    cfg_e5_mode = E5_FULL_BAND;
    req_valid = '0;
    l1_valid = 1'b0;
    e5_valid = 1'b0;
    e5_sb = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "full_band";

    wait (core_rst_n && fe_rst_n);
    wait_configured();
    wait_core(SettleCycles);

    case (test_name)
      "full_band": scenario_full_band();
      "sideband":  scenario_sideband();
      "resets":    scenario_resets();
      default:     $fatal(1, "unknown test %s", test_name);
    endcase

    check_overrun_count();
    $display("words checked %0d, overruns checked %0d, restarts L1 %0d E5 %0d", checked_words,
             checked_overruns, restarts[0], restarts[1]);
    if (checked_words < 1000) fail("too few words checked");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
