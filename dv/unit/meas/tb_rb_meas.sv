// verilator lint_off UNUSEDSIGNAL
// the ring status carries fields that only other units read
module tb_rb_meas;
  import rb_pkg::*;

  localparam int unsigned Lanes = 2;
  localparam int unsigned Channels = 8;
  localparam int unsigned WatchdogCycles = 3000000;

  // register offsets within the unit's range
  localparam logic [11:0] RegCtrl = 12'h000;
  localparam logic [11:0] RegCommand = 12'h004;
  localparam logic [11:0] RegInterval = 12'h008;
  localparam logic [11:0] RegBound = 12'h00C;
  localparam logic [11:0] RegNextLo = 12'h010;
  localparam logic [11:0] RegNextHi = 12'h014;
  localparam logic [11:0] RegEpochCount = 12'h018;
  localparam logic [11:0] RegSkipCount = 12'h01C;
  localparam logic [11:0] RegStatus = 12'h020;
  localparam logic [11:0] RegTimeLo = 12'h024;
  localparam logic [11:0] RegTimeHi = 12'h028;
  localparam logic [11:0] RegLastTLo = 12'h02C;
  localparam logic [11:0] RegLastTHi = 12'h030;
  localparam logic [11:0] RegPpsCtrl = 12'h040;
  localparam logic [11:0] RegPpsPeriod = 12'h044;
  localparam logic [11:0] RegPpsWidth = 12'h048;
  localparam logic [11:0] RegPpsOffsetLo = 12'h04C;
  localparam logic [11:0] RegPpsOffsetHi = 12'h050;
  localparam logic [11:0] RegMarkLo = 12'h060;
  localparam logic [11:0] RegMarkHi = 12'h064;
  localparam logic [11:0] RegMarkCount = 12'h068;
  localparam logic [11:0] RegMarkLost = 12'h06C;

  // clocks, resets, watchdog
  logic fe_clk;
  logic clk;
  logic fe_rst_n;
  logic rst_n;
  int unsigned cycle;
  int errors;

  initial begin
    fe_clk = 1'b0;
    forever #6.11 fe_clk = ~fe_clk;
  end

  initial begin
    clk = 1'b0;
    forever #1.222 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test did not finish in %0d cycles", cycle);
  end

  // receiver time as the intake counts it
  logic [TICK_W-1:0] fe_tick;
  logic [TICK_W-1:0] tick_start = '0;

  always @(posedge fe_clk) begin
    if (!fe_rst_n) fe_tick <= tick_start;
    else fe_tick <= fe_tick + 1'b1;
  end

  // unit under test
  rb_reg_if regs ();
  rb_record_if record ();
  rb_ring_status_if ring_status ();

  logic time_mark;
  logic pps_out;
  logic irq_time_mark;
  logic [Channels-1:0] chan_live;
  logic [Channels-1:0][CHUNK_W-1:0] chan_next_chunk;
  stream_t [Channels-1:0] chan_stream;
  logic [Channels-1:0] chan_ended;
  logic [Lanes-1:0] job_fire;
  job_t job[Lanes];

  rb_meas #(
      .LANES   (Lanes),
      .CHANNELS(Channels)
  ) dut (
      .fe_clk         (fe_clk),
      .fe_rst_n       (fe_rst_n),
      .fe_tick        (fe_tick),
      .time_mark      (time_mark),
      .pps_out        (pps_out),
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs),
      .record         (record),
      .ring_status    (ring_status),
      .chan_live      (chan_live),
      .chan_next_chunk(chan_next_chunk),
      .chan_stream    (chan_stream),
      .chan_ended     (chan_ended),
      .job_fire       (job_fire),
      .job            (job),
      .irq_time_mark  (irq_time_mark)
  );

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // the host takes every beat, as the host's record inputs do
  assign record.ready = rst_n;

  // register bus tasks
  int ready_pct = 100;
  int irq_count;

  always @(posedge clk) if (rst_n && irq_time_mark) irq_count++;

  task automatic reg_access(logic write, logic [11:0] offset, logic [31:0] data, logic [3:0] strobe,
                            output logic err, output logic [31:0] rdata);
    @(negedge clk);
    regs.req_valid = 1'b1;
    regs.req_write = write;
    regs.req_addr  = REG_ADDR_W'(offset >> 2);
    regs.req_wdata = data;
    regs.req_wstrb = write ? strobe : 4'h0;
    while (!regs.req_ready) @(negedge clk);
    @(negedge clk);
    regs.req_valid = 1'b0;
    while (!regs.resp_valid) @(negedge clk);
    err   = regs.resp_err;
    rdata = regs.resp_rdata;
  endtask

  task automatic write_reg(logic [11:0] offset, logic [31:0] data);
    logic err;
    logic [31:0] rdata;
    reg_access(1'b1, offset, data, 4'hf, err, rdata);
    if (err) fail($sformatf("write of %03h answered with an error", offset));
  endtask

  task automatic read_reg(logic [11:0] offset, output logic [31:0] data);
    logic err;
    reg_access(1'b0, offset, 32'h0, 4'h0, err, data);
    if (err) fail($sformatf("read of %03h answered with an error", offset));
  endtask

  task automatic expect_reg(logic [11:0] offset, logic [31:0] expected, logic [31:0] mask,
                            string what);
    logic [31:0] data;
    read_reg(offset, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("%s: %03h read %08h, expected %08h", what, offset, data, expected));
    end
  endtask

  // records as they leave the unit
  logic [MEAS_BEATS-1:0][BEAT_W-1:0] received[$];
  logic [MEAS_BEATS-1:0][BEAT_W-1:0] expected[$];
  logic [MEAS_BEATS-1:0][BEAT_W-1:0] assembling;
  int beat_index;
  int compared;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= 0;
    end else if (record.valid && record.ready) begin
      if (record.ring != RING_MEAS) fail("record on a ring other than measurement");
      if (record.last != (beat_index == MEAS_BEATS - 1)) fail("record last misplaced");
      assembling[beat_index] = record.data;
      if (beat_index == MEAS_BEATS - 1) begin
        received.push_back(assembling);
        beat_index <= 0;
      end else begin
        beat_index <= beat_index + 1;
      end
    end
  end

  task automatic check_records(int timeout);
    int waited;
    waited = 0;
    while (received.size() < expected.size() && waited < timeout) begin
      @(negedge clk);
      waited++;
    end
    if (received.size() != expected.size()) begin
      fail($sformatf("%0d records received, %0d expected", received.size(), expected.size()));
    end
    compared += expected.size();
    while (received.size() != 0 && expected.size() != 0) begin
      logic [MEAS_BEATS-1:0][BEAT_W-1:0] got;
      logic [MEAS_BEATS-1:0][BEAT_W-1:0] want;
      got  = received.pop_front();
      want = expected.pop_front();
      for (int beat = 0; beat < MEAS_BEATS; beat++) begin
        if (got[beat] !== want[beat]) begin
          fail($sformatf("record beat %0d is %032h, expected %032h", beat, got[beat], want[beat]));
        end
      end
    end
    received.delete();
    expected.delete();
  endtask

  // idle inputs and resets
  task automatic idle_inputs();
    regs.req_valid = 1'b0;
    regs.req_write = 1'b0;
    regs.req_addr = '0;
    regs.req_wdata = '0;
    regs.req_wstrb = '0;
    job_fire = '0;
    chan_ended = '0;
    for (int lane = 0; lane < Lanes; lane++) job[lane] = '0;
  endtask

  task automatic reset_core(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    wait_cycles(cycles);
    rst_n = 1'b1;
  endtask

  task automatic reset_fe(int cycles);
    @(negedge fe_clk);
    fe_rst_n = 1'b0;
    repeat (cycles) @(negedge fe_clk);
    fe_rst_n = 1'b1;
  endtask

  task automatic wait_tick(logic [TICK_W-1:0] tick);
    while (fe_tick < tick) @(negedge clk);
  endtask

  task automatic wait_open(logic value);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      read_reg(RegStatus, status);
      polls++;
      if (polls > 20000) begin
        fail($sformatf("STATUS.OPEN did not become %0d", value));
        return;
      end
    end while (status[0] !== value);
  endtask

  task automatic wait_time_valid();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      read_reg(RegStatus, status);
      polls++;
      if (polls > 1000) begin
        fail("STATUS.TIME_VALID did not become 1");
        return;
      end
    end while (status[1] !== 1'b1);
  endtask

  task automatic send_job(int lane, job_t value);
    @(negedge clk);
    job[lane] = value;
    job_fire[lane] = 1'b1;
    @(negedge clk);
    job_fire[lane] = 1'b0;
    wait_cycles(3);
  endtask


  // record fields
  function automatic logic [63:0] header_of(logic [MEAS_BEATS-1:0][BEAT_W-1:0] rec);
    return rec[0][63:0];
  endfunction

  function automatic logic [63:0] expected_header(int kind, int ch, int gen, int seq, logic flag_a,
                                                  logic flag_b);
    rec_header_t value;
    value = '0;
    value.rec_type = REC_MEAS;
    value.ch = CH_W'(ch);
    value.gen = GEN_W'(gen);
    value.length_beats = 4'(MEAS_BEATS);
    value.seq = SEQ_W'(seq);
    value.flags = {4'h0, flag_b, flag_a, 2'(kind)};
    return value;
  endfunction

  task automatic read_time(output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(RegTimeLo, low);
    read_reg(RegTimeHi, high);
    value = {high, low};
  endtask

  task automatic wait_records(int count, int timeout);
    int waited;
    waited = 0;
    while (received.size() < count && waited < timeout) begin
      @(negedge clk);
      waited++;
    end
    if (received.size() < count) begin
      fail($sformatf("%0d records received, %0d expected", received.size(), count));
    end
  endtask

  // register map, responses and reset values
  task automatic test_regs();
    logic err;
    logic [31:0] data;
    logic [63:0] known_before;
    logic [63:0] instant;
    logic [11:0] unmapped[$] = '{12'h034, 12'h03C, 12'h054, 12'h05C, 12'h070, 12'h400, 12'hFFC};
    logic [MEAS_BEATS-1:0][BEAT_W-1:0] rec;

    // an access in the first cycle after a core reset
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    regs.req_valid = 1'b1;
    regs.req_write = 1'b0;
    regs.req_addr = REG_ADDR_W'(RegInterval >> 2);
    regs.req_wstrb = '0;
    #0.1;
    if (!regs.req_ready) fail("register port closed in the first cycle after reset");
    @(negedge clk);
    regs.req_valid = 1'b0;
    if (!regs.resp_valid || regs.resp_err || regs.resp_rdata !== 32'd81_840) begin
      fail("first read after reset not answered with INTERVAL's reset value");
    end

    // reset values
    expect_reg(RegCtrl, 32'h0, '1, "CTRL");
    expect_reg(RegCommand, 32'h0, '1, "COMMAND reads zero");
    expect_reg(RegInterval, 32'd81_840, '1, "INTERVAL");
    expect_reg(RegBound, 32'h0004_0000, '1, "BOUND");
    expect_reg(RegNextLo, 32'h0, '1, "NEXT_LO");
    expect_reg(RegNextHi, 32'h0, '1, "NEXT_HI");
    expect_reg(RegEpochCount, 32'h0, '1, "EPOCH_COUNT");
    expect_reg(RegSkipCount, 32'h0, '1, "SKIP_COUNT");
    expect_reg(RegLastTLo, 32'h0, '1, "LAST_T_LO");
    expect_reg(RegLastTHi, 32'h0, '1, "LAST_T_HI");
    expect_reg(RegPpsCtrl, 32'h0, '1, "PPS_CTRL");
    expect_reg(RegPpsPeriod, 32'd81_840_000, '1, "PPS_PERIOD");
    expect_reg(RegPpsWidth, 32'd8_184_000, '1, "PPS_WIDTH");
    expect_reg(RegPpsOffsetLo, 32'h0, '1, "PPS_OFFSET_LO");
    expect_reg(RegPpsOffsetHi, 32'h0, '1, "PPS_OFFSET_HI");
    expect_reg(RegMarkLo, 32'h0, '1, "MARK_LO");
    expect_reg(RegMarkHi, 32'h0, '1, "MARK_HI");
    expect_reg(RegMarkCount, 32'h0, '1, "MARK_COUNT");
    expect_reg(RegMarkLost, 32'h0, '1, "MARK_LOST");
    wait_cycles(100);
    expect_reg(RegStatus, 32'h2, '1, "STATUS with time valid");

    // unmapped offsets answer an error and read zero
    foreach (unmapped[index]) begin
      reg_access(1'b0, unmapped[index], 32'h0, 4'h0, err, data);
      if (!err || data !== 32'h0) fail($sformatf("read of %03h not refused", unmapped[index]));
      reg_access(1'b1, unmapped[index], 32'hffff_ffff, 4'hf, err, data);
      if (!err) fail($sformatf("write of %03h not refused", unmapped[index]));
    end

    // strobes, read-only registers, NEXT taken with its high word
    reg_access(1'b1, RegInterval, 32'h1234_5678, 4'b0101, err, data);
    expect_reg(RegInterval, 32'h0034_0078 | (32'd81_840 & 32'hff00_ff00), '1, "INTERVAL strobes");
    write_reg(RegEpochCount, 32'hffff_ffff);
    expect_reg(RegEpochCount, 32'h0, '1, "EPOCH_COUNT read-only");
    write_reg(RegNextLo, 32'hdead_0000);
    expect_reg(RegNextLo, 32'h0, '1, "NEXT_LO held until NEXT_HI");
    write_reg(RegNextHi, 32'h0000_0007);
    expect_reg(RegNextLo, 32'hdead_0000, '1, "NEXT_LO");
    expect_reg(RegNextHi, 32'h0000_0007, '1, "NEXT_HI");

    // time: the high word is the one latched by the low-word read
    read_time(known_before);
    if (known_before == 0 || known_before > fe_tick)
      fail($sformatf("known time %0d, tick %0d", known_before, fe_tick));
    if (fe_tick - known_before > 16)
      fail($sformatf("known time %0d lags tick %0d", known_before, fe_tick));

    // a commanded epoch with no member gives an empty epoch record
    received.delete();
    read_time(known_before);
    write_reg(RegCommand, 32'h0);
    wait_open(1'b0);
    wait_records(1, 2000);
    read_reg(RegLastTLo, data);
    instant = {32'h0, data};
    read_reg(RegLastTHi, data);
    instant[63:32] = data;
    if (instant < known_before + 64 || instant > known_before + 64 + 24) begin
      fail($sformatf("commanded instant %0d, known time known_before %0d", instant, known_before));
    end
    rec = received.pop_front();
    if (header_of(
            rec
        ) !== expected_header(
            1, 127, 0, 0, 1'b0, 1'b1
        ) || rec[0][127:64] !== instant || rec[1] !== '0 || rec[2] !== '0 || rec[3] !== '0) begin
      fail($sformatf("commanded epoch record %0128h", rec));
    end
    expect_reg(RegEpochCount, 32'h1, '1, "EPOCH_COUNT after a command");

    // a command while an epoch is open is skipped
    chan_live = '0;
    chan_live[5] = 1'b1;
    chan_stream[5] = STREAM_E5;
    chan_next_chunk[5] = '0;
    ring_status.running = '1;
    ring_status.origin = '0;
    write_reg(RegBound, 32'd3000);
    write_reg(RegCommand, 32'h0);
    expect_reg(RegStatus, 32'h3, '1, "STATUS open");
    write_reg(RegCommand, 32'h0);
    expect_reg(RegSkipCount, 32'h1, '1, "SKIP_COUNT after a command while open");

    // periodic epochs that fall due while the epoch is open are skipped, and NEXT moves on
    read_time(known_before);
    write_reg(RegInterval, 32'd100);
    write_reg(RegNextLo, 32'(known_before + 100));
    write_reg(RegNextHi, 32'((known_before + 100) >> 32));
    write_reg(RegCtrl, 32'h1);
    wait_cycles(1200);
    write_reg(RegCtrl, 32'h0);
    expect_reg(RegStatus, 32'h3, '1, "epoch still open");
    read_reg(RegSkipCount, data);
    if (data < 32'd3) fail($sformatf("SKIP_COUNT %0d after periodic epochs while open", data));
    read_reg(RegNextLo, data);
    if (data < 32'(known_before + 300)) fail($sformatf("NEXT_LO %0d did not move on", data));
    expect_reg(RegEpochCount, 32'h2, '1, "no epoch taken while open");
    wait_open(1'b0);
    wait_records(1, 2000);
    rec = received.pop_front();
    if (header_of(
            rec
        ) !== expected_header(
            1, 127, 0, 1, 1'b1, 1'b1
        ) || rec[3] !== 128'h20 || rec[1] !== '0 || rec[2] !== '0) begin
      fail($sformatf("bounded epoch record %0128h", rec));
    end
    chan_live = '0;

    // a periodic instant in the past is skipped and NEXT caught up
    read_time(known_before);
    write_reg(RegInterval, 32'd100);
    write_reg(RegNextLo, 32'(known_before - 2000));
    write_reg(RegNextHi, 32'((known_before - 2000) >> 32));
    write_reg(RegCtrl, 32'h1);
    wait_cycles(400);
    write_reg(RegCtrl, 32'h0);
    read_reg(RegSkipCount, data);
    if (data < 32'd18) fail($sformatf("SKIP_COUNT %0d after a NEXT in the past", data));
    read_reg(RegNextLo, data);
    if (data <= 32'(known_before) || data > 32'(known_before + 10000)) begin
      fail($sformatf("NEXT_LO %0d not caught up to %0d", data, known_before));
    end
    received.delete();
  endtask

  // pulse per second against its edge instants
  logic pps_check;
  logic [63:0] pps_offset;
  logic [31:0] pps_period;
  logic [31:0] pps_width;
  int pps_high_cycles;

  function automatic logic pps_expected(logic [63:0] tick);
    logic [63:0] since;
    logic [63:0] edge_tick;
    if (tick <= pps_offset) return 1'b0;
    since = tick - 1 - pps_offset;
    edge_tick = pps_offset + since - (since % 64'(pps_period));
    return tick <= edge_tick + 64'(pps_width);
  endfunction

  always @(posedge fe_clk) begin
    if (pps_check) begin
      if (pps_out !== pps_expected(fe_tick)) begin
        fail($sformatf("pps_out %b at tick %0d", pps_out, fe_tick));
      end
      if (pps_out) pps_high_cycles++;
    end
  end

  task automatic program_pps(logic enable, logic [63:0] offset, logic [31:0] period,
                             logic [31:0] width);
    write_reg(RegPpsPeriod, period);
    write_reg(RegPpsWidth, width);
    write_reg(RegPpsOffsetLo, offset[31:0]);
    write_reg(RegPpsOffsetHi, offset[63:32]);
    write_reg(RegPpsCtrl, {31'h0, enable});
  endtask

  task automatic test_pps();
    logic [63:0] now;
    pps_check = 1'b0;
    pps_high_cycles = 0;

    // edges ahead of the time base
    read_time(now);
    pps_offset = now + 400;
    pps_period = 50;
    pps_width  = 7;
    program_pps(1'b1, pps_offset, pps_period, pps_width);
    @(negedge fe_clk);
    pps_check = 1'b1;
    repeat (1200) @(negedge fe_clk);
    if (pps_high_cycles < 7 * 14) fail($sformatf("pps high for %0d cycles", pps_high_cycles));

    // a width at the period keeps it high
    pps_check = 1'b0;
    read_time(now);
    pps_offset = now + 300;
    pps_width  = 50;
    program_pps(1'b1, pps_offset, pps_period, pps_width);
    // the previous configuration runs until the new one has crossed
    repeat (20) @(negedge fe_clk);
    pps_check = 1'b1;
    repeat (600) @(negedge fe_clk);

    // an offset far in the past is caught up one period a cycle
    pps_check = 1'b0;
    read_time(now);
    pps_offset = now - 20000;
    pps_period = 64;
    pps_width  = 3;
    program_pps(1'b1, pps_offset, pps_period, pps_width);
    repeat (400) @(negedge fe_clk);
    pps_check = 1'b1;
    repeat (600) @(negedge fe_clk);

    // disabled: low
    pps_check = 1'b0;
    program_pps(1'b0, pps_offset, pps_period, pps_width);
    repeat (10) @(negedge fe_clk);
    repeat (300) begin
      @(negedge fe_clk);
      if (pps_out !== 1'b0) fail("pps_out high while disabled");
    end

    // a front-end reset: low in reset, then the programmed configuration again
    pps_offset = 64'd500;
    program_pps(1'b1, pps_offset, pps_period, pps_width);
    reset_fe(5);
    if (pps_out !== 1'b0) fail("pps_out high after a front-end reset");
    repeat (100) @(negedge fe_clk);
    pps_check = 1'b1;
    repeat (1000) @(negedge fe_clk);
    expect_reg(RegCtrl, 32'h0, '1, "CTRL after a front-end restart");

    // a core reset sends the reset configuration, which disables the output
    pps_check = 1'b0;
    reset_core(8);
    repeat (60) @(negedge fe_clk);
    repeat (300) begin
      @(negedge fe_clk);
      if (pps_out !== 1'b0) fail("pps_out high after a core reset");
    end
  endtask

  // a configuration in every tick of a running pulse, the last included
  task automatic test_pps_reconfig();
    logic [63:0] now;
    logic [63:0] edge_tick;
    int last_tick_arrivals;
    pps_check = 1'b0;
    read_time(now);
    pps_offset = now + 400;
    pps_period = 256;
    pps_width  = 40;
    program_pps(1'b1, pps_offset, pps_period, pps_width);
    @(negedge fe_clk);
    pps_check = 1'b1;

    // the offset sent is the edge of the pulse in progress, so the output must not change
    last_tick_arrivals = 0;
    for (int delay = 0; delay < 40; delay++) begin
      @(posedge pps_out);
      edge_tick = pps_offset + (fe_tick - pps_offset) / pps_period * pps_period;
      repeat (delay) @(negedge fe_clk);
      write_reg(RegPpsOffsetLo, edge_tick[31:0]);
      write_reg(RegPpsOffsetHi, edge_tick[63:32]);
      fork
        write_reg(RegPpsCtrl, 32'h1);
        begin
          repeat (60) begin
            @(posedge fe_clk);
            if (dut.u_fe.cfg_valid && dut.u_fe.remain_q == 1) last_tick_arrivals++;
          end
        end
      join
    end
    $display("%0d configurations arrived in the last tick of a pulse", last_tick_arrivals);
    if (last_tick_arrivals == 0) fail("no configuration arrived in the last tick of a pulse");
    pps_check = 1'b0;
    program_pps(1'b0, pps_offset, pps_period, pps_width);
  endtask

  // time marks: stamps, counts, lost marks, records and interrupts
  logic [63:0] mark_ticks[$];

  task automatic pulse_mark(int high_cycles, int low_cycles);
    @(negedge fe_clk);
    #($urandom_range(1, 5));
    time_mark = 1'b1;
    mark_ticks.push_back(fe_tick + 1);
    repeat (high_cycles) @(negedge fe_clk);
    time_mark = 1'b0;
    repeat (low_cycles) @(negedge fe_clk);
  endtask

  task automatic test_mark();
    logic [31:0] data;
    received.delete();
    mark_ticks.delete();

    // spaced marks: every one captured
    repeat (4) pulse_mark(3, 40);
    wait_cycles(100);
    expect_reg(RegMarkCount, 32'd4, '1, "MARK_COUNT");
    expect_reg(RegMarkLost, 32'd0, '1, "MARK_LOST");
    expect_reg(RegMarkLo, mark_ticks[3][31:0], '1, "MARK_LO");
    expect_reg(RegMarkHi, mark_ticks[3][63:32], '1, "MARK_HI");
    if (irq_count != 4) fail($sformatf("%0d time-mark interrupts", irq_count));
    wait_records(4, 1000);
    for (int mark = 0; mark < 4; mark++) begin
      logic [MEAS_BEATS-1:0][BEAT_W-1:0] rec;
      rec = received.pop_front();
      if (header_of(
              rec
          ) !== expected_header(
              2, 127, 0, mark, 1'b0, 1'b0
          ) || rec[0][127:64] !== mark_ticks[mark] || rec[1] !== {64'h0, 32'h0, 32'(mark)} ||
              rec[2] !== '0 || rec[3] !== '0) begin
        fail($sformatf("mark record %0d: %0128h, stamp %0d", mark, rec, mark_ticks[mark]));
      end
    end

    // marks while the core is in reset: the front end holds the first and loses the others,
    // and the next capture carries the count
    mark_ticks.delete();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) pulse_mark(2, 2);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(300);
    pulse_mark(3, 40);
    wait_cycles(100);
    expect_reg(RegMarkCount, 32'd2, '1, "MARK_COUNT after marks in a core reset");
    expect_reg(RegMarkLost, 32'd4, '1, "MARK_LOST after marks in a core reset");
    wait_records(2, 1000);
    begin
      logic [MEAS_BEATS-1:0][BEAT_W-1:0] rec;
      rec = received.pop_front();
      if (header_of(
              rec
          ) !== expected_header(
              2, 127, 0, 0, 1'b0, 1'b0
          ) || rec[0][127:64] !== mark_ticks[0] || rec[1] !== '0) begin
        fail($sformatf("mark record held over a core reset: %0128h, stamp %0d", rec, mark_ticks[0]
             ));
      end
      rec = received.pop_front();
      if (header_of(
              rec
          ) !== expected_header(
              2, 127, 0, 1, 1'b1, 1'b0
          ) || rec[0][127:64] !== mark_ticks[5] || rec[1] !== {64'h0, 32'd4, 32'd1}) begin
        fail($sformatf("mark record after lost marks: %0128h, stamp %0d", rec, mark_ticks[5]));
      end
    end
  endtask

  // MARK_HI across the 32-bit wrap of the stamp, with the tick count started just below it
  task automatic test_mark_wrap();
    received.delete();
    mark_ticks.delete();
    pulse_mark(3, 40);
    wait_cycles(100);
    if (mark_ticks[0][63:32] != tick_start[63:32]) fail("first mark not ahead of the wrap");
    expect_reg(RegMarkCount, 32'd1, '1, "MARK_COUNT");
    expect_reg(RegMarkLo, mark_ticks[0][31:0], '1, "MARK_LO of the first mark");

    // a later mark leaves the high word that the MARK_LO read latched
    wait_tick({tick_start[63:32] + 32'd1, 32'd20});
    pulse_mark(3, 40);
    wait_cycles(100);
    expect_reg(RegMarkCount, 32'd2, '1, "MARK_COUNT");
    expect_reg(RegMarkHi, mark_ticks[0][63:32], '1, "MARK_HI latched before the second mark");
    expect_reg(RegMarkLo, mark_ticks[1][31:0], '1, "MARK_LO of the second mark");
    expect_reg(RegMarkHi, mark_ticks[1][63:32], '1, "MARK_HI of the second mark");

    wait_records(2, 1000);
    for (int mark = 0; mark < 2; mark++) begin
      logic [MEAS_BEATS-1:0][BEAT_W-1:0] rec;
      rec = received.pop_front();
      if (rec[0][127:64] !== mark_ticks[mark]) begin
        fail($sformatf(
             "mark record %0d: stamp %0h, expected %0h", mark, rec[0][127:64], mark_ticks[mark]));
      end
    end
  endtask

  // resets while an epoch is open
  task automatic test_reset();
    logic [31:0] data;
    logic [63:0] now;
    received.delete();
    ring_status.running = '1;
    ring_status.origin = '0;
    chan_live = '0;
    chan_live[1] = 1'b1;
    chan_live[6] = 1'b1;
    chan_stream[1] = STREAM_L1;
    chan_stream[6] = STREAM_E5;
    chan_next_chunk = '0;

    // a core reset forgets the open epoch, and a command in the first cycle after it is skipped
    write_reg(RegCommand, 32'h0);
    expect_reg(RegStatus, 32'h3, '1, "epoch open");
    reset_core(6);
    wait_time_valid();
    expect_reg(RegStatus, 32'h0, 32'h1, "no epoch after a core reset");
    expect_reg(RegEpochCount, 32'h0, '1, "EPOCH_COUNT after a core reset");
    wait_cycles(200);
    if (received.size() != 0) fail("a record after a core reset");

    // a front-end reset ends the members through the scheduler, and the epoch closes absent
    write_reg(RegInterval, 32'd50000);
    read_time(now);
    write_reg(RegNextLo, 32'(now + 300));
    write_reg(RegNextHi, 32'((now + 300) >> 32));
    write_reg(RegCtrl, 32'h1);
    wait_open(1'b1);
    reset_fe(5);
    @(negedge clk);
    chan_ended[1] = 1'b1;
    chan_ended[6] = 1'b1;
    @(negedge clk);
    chan_ended = '0;
    wait_open(1'b0);
    wait_records(1, 1000);
    begin
      logic [MEAS_BEATS-1:0][BEAT_W-1:0] rec;
      rec = received.pop_front();
      if (rec[2] !== 128'h42 || rec[1] !== '0 || rec[3] !== '0) begin
        fail($sformatf("epoch record after a front-end reset %0128h", rec));
      end
    end
    wait_cycles(100);
    expect_reg(RegCtrl, 32'h0, '1, "PERIODIC cleared by the front-end restart");
    read_time(now);
    if (now > 64'd100) fail($sformatf("known time %0d after the front-end reset", now));
    chan_live = '0;
  endtask

  // script from the reference generator
  task automatic run_script(string path);
    int handle;
    string line;
    string command;
    int line_number;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    line_number = 0;
    while ($fgets(
        line, handle
    ) > 0) begin
      logic [2047:0] value_a;
      logic [2047:0] value_b;
      logic [2047:0] value_c;
      logic [2047:0] value_d;
      int fields;
      line_number++;
      fields = $sscanf(line, "%s", command);
      if (fields != 1) continue;
      case (command)
        "origin": begin
          fields = $sscanf(line, "%s %d %d %h", command, value_a, value_b, value_c);
          ring_status.origin[value_a[1:0]] = value_c[TICK_W-1:0];
          ring_status.running[value_a[1:0]] = value_b[0];
        end
        "chan": begin
          fields = $sscanf(line, "%s %d %d %h %d", command, value_a, value_b, value_c, value_d);
          chan_live[value_a[2:0]] = value_b[0];
          chan_next_chunk[value_a[2:0]] = value_c[CHUNK_W-1:0];
          chan_stream[value_a[2:0]] = stream_t'(value_d[1:0]);
        end
        "wr": begin
          fields = $sscanf(line, "%s %h %h", command, value_a, value_b);
          write_reg(value_a[11:0], value_b[31:0]);
        end
        "rd": begin
          fields = $sscanf(line, "%s %h %h %h", command, value_a, value_b, value_c);
          expect_reg(value_a[11:0], value_b[31:0], value_c[31:0], $sformatf("line %0d", line_number
                     ));
        end
        "wait_tick": begin
          fields = $sscanf(line, "%s %h", command, value_a);
          wait_tick(value_a[TICK_W-1:0]);
        end
        "wait_open": begin
          fields = $sscanf(line, "%s %d", command, value_a);
          wait_open(value_a[0]);
        end
        "job": begin
          fields = $sscanf(line, "%s %d %h", command, value_a, value_b);
          send_job(int'(value_a[0]), job_t'(value_b[$bits(job_t)-1:0]));
        end
        "ended": begin
          fields = $sscanf(line, "%s %d", command, value_a);
          @(negedge clk);
          chan_ended[value_a[2:0]] = 1'b1;
          @(negedge clk);
          chan_ended = '0;
        end
        "expect": begin
          fields = $sscanf(line, "%s %h", command, value_a);
          expected.push_back(value_a[MEAS_BEATS*BEAT_W-1:0]);
        end
        "check": check_records(200000);
        default: fail($sformatf("line %0d: unknown command %s", line_number, command));
      endcase
    end
    $fclose(handle);
  endtask

  initial begin
    string test;
    string script;
    int seed;
    errors = 0;
    cycle = 0;
    irq_count = 0;
    compared = 0;
    pps_check = 1'b0;
    time_mark = 1'b0;
    fe_rst_n = 1'b0;
    rst_n = 1'b0;
    chan_live = '0;
    chan_next_chunk = '0;
    chan_stream = '0;
    ring_status.origin = '0;
    ring_status.running = '0;
    ring_status.written = '0;
    ring_status.restart = '0;
    ring_status.e5_mode = E5_FULL_BAND;
    idle_inputs();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test)) test = "script";
    if (!$value$plusargs("TICK_START=%h", tick_start)) tick_start = '0;
    fork
      reset_fe(6);
      reset_core(20);
    join
    wait_cycles(40);
    wait_time_valid();

    case (test)
      "script": begin
        if (!$value$plusargs("SCRIPT=%s", script)) script = "script.txt";
        run_script(script);
      end
      "regs": test_regs();
      "pps": test_pps();
      "mark": test_mark();
      "pps_reconfig": test_pps_reconfig();
      "mark_wrap": test_mark_wrap();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test));
    endcase

    wait_cycles(20);
    $display("%0d records compared, %0d time-mark interrupts", compared, irq_count);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
