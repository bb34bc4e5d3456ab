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

  always @(posedge fe_clk) begin
    if (!fe_rst_n) fe_tick <= '0;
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

  always @(posedge clk) if (irq_time_mark) irq_count++;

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

  task automatic send_job(int lane, job_t value);
    @(negedge clk);
    job[lane] = value;
    job_fire[lane] = 1'b1;
    @(negedge clk);
    job_fire[lane] = 1'b0;
    wait_cycles(3);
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
    while ($fgets(line, handle) > 0) begin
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
          expect_reg(value_a[11:0], value_b[31:0], value_c[31:0], $sformatf("line %0d",
                                                                            line_number));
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
    fork
      reset_fe(6);
      reset_core(20);
    join
    wait_cycles(40);

    case (test)
      "script": begin
        if (!$value$plusargs("SCRIPT=%s", script)) script = "script.txt";
        run_script(script);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    wait_cycles(20);
    $display("%0d records compared, %0d time-mark interrupts", compared, irq_count);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
