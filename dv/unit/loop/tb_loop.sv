module tb_loop;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;

  localparam int InitCycles = 2;
  localparam int NullCycles = 3;
  localparam int ClosedCycles = 19;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  rb_disc_if disc_port ();
  rb_nco_update_if update_port ();
  rb_init_if init_port ();
  rb_reg_if reg_port ();
  logic irq_lock;
  logic irq_coast_timeout;

  rb_loop u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .disc             (disc_port),
      .update           (update_port),
      .init             (init_port),
      .regs             (reg_port),
      .irq_lock         (irq_lock),
      .irq_coast_timeout(irq_coast_timeout)
  );

  int failures = 0;
  int checks = 0;
  int update_stall = 0;
  int answers = 0;
  int accesses = 0;
  int irq_seen = 0;

  // answers of the register port, counted apart from the accesses
  always @(posedge clk) if (rst_n && reg_port.resp_valid) answers <= answers + 1;

  // interrupts only with a taken update
  always @(posedge clk) begin
    if ((irq_lock || irq_coast_timeout) && !(update_port.valid && update_port.ready)) begin
      $error("interrupt event without an update");
    end
  end

  task automatic fail(input string what);
    failures++;
    $error("%s", what);
  endtask

  task automatic idle_ports();
    disc_port.valid = 1'b0;
    disc_port.disc = '0;
    init_port.valid = 1'b0;
    init_port.ch = '0;
    init_port.gen = '0;
    init_port.carr_rate = '0;
    init_port.code_rate = '0;
    update_port.ready = 1'b0;
    reg_port.req_valid = 1'b0;
    reg_port.req_write = 1'b0;
    reg_port.req_addr = '0;
    reg_port.req_wdata = '0;
    reg_port.req_wstrb = '0;
  endtask

  // reset held for six cycles with the ports checked closed; ends at a falling edge with
  // rst_n still low
  task automatic core_reset_held();
    @(negedge clk);
    idle_ports();
    rst_n = 1'b0;
    repeat (6) begin
      @(negedge clk);
      if (update_port.valid || disc_port.ready || init_port.ready || reg_port.req_ready
          || reg_port.resp_valid) begin
        fail("a port is open during reset");
      end
    end
    answers  = 0;
    accesses = 0;
  endtask

  task automatic core_reset();
    core_reset_held();
    rst_n = 1'b1;
  endtask

  // a core reset while a closed update is in progress, and a read in the first cycle after it
  task automatic reset_mid_update(input disc_t disc, input int delay, input logic [15:0] addr,
                                  input logic [31:0] expected);
    longint taken;
    offer_disc(disc, taken);
    repeat (delay) @(negedge clk);
    core_reset_held();
    rst_n = 1'b1;
    reg_port.req_valid = 1'b1;
    reg_port.req_write = 1'b0;
    reg_port.req_addr = addr;
    reg_port.req_wstrb = '0;
    #0.1;
    checks++;
    if (!reg_port.req_ready) fail("register port closed in the first cycle after reset");
    accesses++;
    @(negedge clk);
    reg_port.req_valid = 1'b0;
    if (!reg_port.resp_valid || reg_port.resp_err || reg_port.resp_rdata != expected) begin
      fail($sformatf(
           "read %h after reset: valid %0d err %0d data %h, expected %h",
           addr,
           reg_port.resp_valid,
           reg_port.resp_err,
           reg_port.resp_rdata,
           expected
           ));
    end
    repeat (30) begin
      @(negedge clk);
      if (update_port.valid) fail("update of a request abandoned by the reset");
    end
  endtask

  // one update, taken after a random stall; returns the cycle it was first offered
  task automatic take_update(output nco_update_t update, output longint offered, output logic lock,
                             output logic coast);
    int stall;
    @(negedge clk);
    while (!update_port.valid) @(negedge clk);
    offered = cycle;
    stall   = update_stall > 0 ? $urandom_range(update_stall) : 0;
    repeat (stall) begin
      @(negedge clk);
      if (!update_port.valid) fail("update withdrawn");
    end
    update_port.ready = 1'b1;
    #0.1;
    update = update_port.update;
    lock   = irq_lock;
    coast  = irq_coast_timeout;
    @(negedge clk);
    update_port.ready = 1'b0;
  endtask

  task automatic offer_disc(input disc_t disc, output longint taken);
    @(negedge clk);
    disc_port.valid = 1'b1;
    disc_port.disc  = disc;
    forever begin
      #0.1;
      if (disc_port.ready) break;
      @(negedge clk);
    end
    taken = cycle;
    @(negedge clk);
    disc_port.valid = 1'b0;
    disc_port.disc  = '0;
  endtask

  task automatic offer_init(input logic [CH_W-1:0] ch, input logic [GEN_W-1:0] gen,
                            input logic [31:0] carr, input logic [31:0] code, output longint taken);
    @(negedge clk);
    init_port.valid = 1'b1;
    init_port.ch = ch;
    init_port.gen = gen;
    init_port.carr_rate = carr;
    init_port.code_rate = code;
    forever begin
      #0.1;
      if (init_port.ready) break;
      @(negedge clk);
    end
    taken = cycle;
    @(negedge clk);
    init_port.valid = 1'b0;
  endtask

  task automatic reg_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strobe, output logic [31:0] rdata, output logic err,
                            output int latency);
    longint taken;
    @(negedge clk);
    reg_port.req_valid = 1'b1;
    reg_port.req_write = write;
    reg_port.req_addr  = addr;
    reg_port.req_wdata = wdata;
    reg_port.req_wstrb = strobe;
    forever begin
      #0.1;
      if (reg_port.req_ready) break;
      @(negedge clk);
    end
    taken = cycle;
    accesses++;
    @(negedge clk);
    reg_port.req_valid = 1'b0;
    reg_port.req_wdata = $urandom;
    while (!reg_port.resp_valid) @(negedge clk);
    latency = int'(cycle - taken);
    rdata = reg_port.resp_rdata;
    err = reg_port.resp_err;
  endtask

  // expected update fields
  typedef struct {
    logic [2:0]  mode;
    logic [31:0] carr;
    logic [31:0] code;
    logic [31:0] sc;
    logic        sync;
    logic [7:0]  epoch;
    logic [47:0] sec;
    logic        lock;
    logic        coast;
  } expect_t;

  task automatic check_update(input string what, input nco_update_t update,
                              input logic [CH_W-1:0] ch, input logic [GEN_W-1:0] gen,
                              input expect_t expected, input logic lock, input logic coast);
    checks++;
    if (update.ch != ch || update.gen != gen || !update.write
        || update.ctl.mode != loop_mode_t'(expected.mode) || update.ctl.carr_rate != expected.carr
        || update.ctl.code_rate != expected.code || update.ctl.sc_offset != expected.sc
        || update.ctl.sync_toggle != expected.sync || update.ctl.epoch_delta != expected.epoch
        || update.ctl.sec_delta != expected.sec || lock != expected.lock
        || coast != expected.coast) begin
      fail($sformatf(
           "%s ch %0d: update ch %0d gen %0d mode %0d carr %h code %h sc %h sync %0d epoch %h sec %h irq %0d%0d, expected ch %0d gen %0d mode %0d carr %h code %h sc %h sync %0d epoch %h sec %h irq %0d%0d",
           what,
           ch,
           update.ch,
           update.gen,
           update.ctl.mode,
           update.ctl.carr_rate,
           update.ctl.code_rate,
           update.ctl.sc_offset,
           update.ctl.sync_toggle,
           update.ctl.epoch_delta,
           update.ctl.sec_delta,
           lock,
           coast,
           ch,
           gen,
           expected.mode,
           expected.carr,
           expected.code,
           expected.sc,
           expected.sync,
           expected.epoch,
           expected.sec,
           expected.lock,
           expected.coast
           ));
    end
    if (lock || coast) irq_seen++;
  endtask

  // operation file
  int fd;
  string case_dir;

  task automatic read_expect(output expect_t expected);
    int got;
    got = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h",
        expected.mode,
        expected.carr,
        expected.code,
        expected.sc,
        expected.sync,
        expected.epoch,
        expected.sec,
        expected.lock,
        expected.coast
    );
    if (got != 9) $fatal(1, "malformed expectation");
  endtask

  task automatic read_disc(output disc_t disc);
    int got;
    logic [15:0] value[11];
    logic [31:0] ctl_word[3];
    logic [47:0] sec;
    logic [7:0] epoch;
    logic sync;
    logic [2:0] mode;
    logic loop_closed;
    logic [15:0] gains[10];
    logic [31:0] nominal;
    logic [31:0] carrier_to_code;
    got = $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h",
        value[0],
        value[1],
        value[2],
        value[3],
        value[4],
        value[5],
        value[6],
        value[7],
        value[8],
        value[9],
        value[10]
    );
    got += $fscanf(
        fd, "%h %h %h %h %h %h %h", sec, epoch, sync, mode, ctl_word[0], ctl_word[1], ctl_word[2]
    );
    got += $fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h",
        loop_closed,
        gains[0],
        gains[1],
        gains[2],
        gains[3],
        gains[4],
        gains[5],
        gains[6],
        gains[7],
        gains[8],
        nominal,
        carrier_to_code
    );
    if (got != 30) $fatal(1, "malformed set (%0d fields)", got);

    // fields the loop must not use are random
    for (int word = 0; word * 32 < $bits(disc_t); word++) begin
      disc[word*32+:32] = $urandom;
    end
    disc.ch = CH_W'(value[0]);
    disc.gen = GEN_W'(value[1]);
    disc.split = value[2][0];
    disc.null_disc = value[3][0];
    disc.code_lock = value[4][0];
    disc.phase_lock = value[5][0];
    disc.pll_disc = value[6];
    disc.fll_disc = value[7];
    disc.code_disc = value[8];
    disc.sc_disc = value[9];
    disc.sp_disc = value[10];
    disc.ctl.sec_delta = sec;
    disc.ctl.epoch_delta = epoch;
    disc.ctl.sync_toggle = sync;
    disc.ctl.mode = loop_mode_t'(mode);
    disc.ctl.sc_offset = ctl_word[0];
    disc.ctl.code_rate = ctl_word[1];
    disc.ctl.carr_rate = ctl_word[2];
    disc.cfg.loop_closed = loop_closed;
    disc.cfg.pll_k1 = gains[0];
    disc.cfg.pll_k2 = gains[1];
    disc.cfg.pll_k3 = gains[2];
    disc.cfg.fll_k1 = gains[3];
    disc.cfg.fll_k2 = gains[4];
    disc.cfg.dll_k1 = gains[5];
    disc.cfg.dll_k2 = gains[6];
    disc.cfg.sdll_k1 = gains[7];
    disc.cfg.sc_half_period = gains[8];
    disc.cfg.code_rate_nominal = nominal;
    disc.cfg.carrier_to_code = carrier_to_code;
  endtask

  task automatic check_reg(input string what, input logic write, input logic [15:0] addr,
                           input logic [31:0] rdata, input logic err, input int latency,
                           input logic [31:0] expected_data, input logic expected_err,
                           input int expected_latency);
    checks++;
    if (err != expected_err || (!write && !err && rdata != expected_data)) begin
      fail($sformatf(
           "%s %h: data %h err %0d, expected %h err %0d",
           what,
           addr,
           rdata,
           err,
           expected_data,
           expected_err
           ));
    end
    if (latency != expected_latency) begin
      fail($sformatf(
           "%s %h answered after %0d cycles, expected %0d", what, addr, latency, expected_latency));
    end
  endtask

  function automatic int write_latency(input logic [15:0] addr, input logic [3:0] strobe);
    if (addr[15] && addr[14:11] == '0 && addr[3:0] == 4'h0 && strobe != 4'hf) return 2;
    return 1;
  endfunction

  task automatic run_ops();
    byte op;
    int  got;
    int  count = 0;
    forever begin
      got = $fscanf(fd, " %c", op);
      if (got != 1) $fatal(1, "operation file ends without E");
      count++;
      unique case (op)
        "E": break;
        "X": core_reset();
        "Y": begin
          disc_t disc;
          int delay;
          logic [15:0] addr;
          logic [31:0] expected;
          read_disc(disc);
          got = $fscanf(fd, "%h %h %h", delay, addr, expected);
          reset_mid_update(disc, delay, addr, expected);
        end
        "I": begin
          logic [ CH_W-1:0] ch;
          logic [GEN_W-1:0] gen;
          logic [31:0] carr, code;
          expect_t expected;
          nco_update_t update;
          longint taken, offered;
          logic lock, coast;
          got = $fscanf(fd, "%h %h %h %h", ch, gen, carr, code);
          read_expect(expected);
          offer_init(ch, gen, carr, code, taken);
          take_update(update, offered, lock, coast);
          check_update("init", update, ch, gen, expected, lock, coast);
          if (offered - taken != InitCycles) begin
            fail($sformatf("init update after %0d cycles", offered - taken));
          end
        end
        "D", "M": begin
          disc_t disc;
          expect_t expected;
          nco_update_t update;
          longint taken, offered;
          logic lock, coast;
          logic [15:0] addr;
          logic [31:0] data, rdata;
          logic [3:0] strobe;
          logic err, expected_err;
          int latency;
          read_disc(disc);
          if (op == "M") got = $fscanf(fd, "%h %h %h", addr, data, strobe);
          read_expect(expected);
          if (op == "M") got = $fscanf(fd, "%h", expected_err);
          if (op == "D") begin
            offer_disc(disc, taken);
          end else begin
            // set and register write offered in the same cycle
            fork
              offer_disc(disc, taken);
              reg_access(1'b1, addr, data, strobe, rdata, err, latency);
            join
            check_reg("meeting write", 1'b1, addr, rdata, err, latency, '0, expected_err,
                      write_latency(addr, strobe));
          end
          take_update(update, offered, lock, coast);
          check_update(op == "D" ? "set" : "meeting set", update, disc.ch, disc.gen, expected, lock,
                       coast);
          if (offered - taken != ClosedCycles && offered - taken != NullCycles) begin
            fail($sformatf("update after %0d cycles", offered - taken));
          end
        end
        "W", "R": begin
          logic [15:0] addr;
          logic [31:0] data, rdata, expected_data;
          logic [3:0] strobe;
          logic err, expected_err;
          int latency;
          if (op == "W") begin
            got = $fscanf(fd, "%h %h %h %h", addr, data, strobe, expected_err);
            reg_access(1'b1, addr, data, strobe, rdata, err, latency);
            check_reg("write", 1'b1, addr, rdata, err, latency, '0, expected_err, write_latency(
                      addr, strobe));
          end else begin
            got = $fscanf(fd, "%h %h %h", addr, expected_data, expected_err);
            reg_access(1'b0, addr, $urandom, 4'(($urandom)), rdata, err, latency);
            check_reg("read", 1'b0, addr, rdata, err, latency, expected_data, expected_err, 1);
          end
        end
        default: $fatal(1, "unknown operation %c", op);
      endcase
    end
    $display("loop: %0d operations, %0d checks, %0d interrupt events", count, checks, irq_seen);
  endtask

  initial begin
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = "cases";
    void'($value$plusargs("UPDATE_STALL=%d", update_stall));
    fd = $fopen({case_dir, "/ops.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/ops.txt", case_dir);
    idle_ports();
    core_reset();
    run_ops();
    repeat (4) @(negedge clk);
    if (answers != accesses) fail($sformatf("%0d answers to %0d accesses", answers, accesses));
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks", failures, checks);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "time-out");
  end

endmodule
