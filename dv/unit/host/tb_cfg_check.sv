module tb_cfg_check;
  import rb_pkg::*;

  localparam int unsigned CheckLatency = 2;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned QuietCycles = 8;
  localparam int unsigned WatchdogCycles = 5000;

  typedef struct {
    string     name;
    chan_cfg_t cfg;
    logic      l1_channel;
    cfg_err_t  error;
  } fail_case_t;

  logic clk;
  logic rst_n = 1'b0;
  chan_cfg_t cfg;
  logic l1_channel = 1'b0;
  cfg_err_t error;
  int unsigned cycle = 0;
  int errors = 0;
  fail_case_t cases[$];

  initial begin
    clk = 1'b0;
    forever #1.222 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test did not finish in %0d cycles", cycle);
  end

  rb_host_cfg_check u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .l1_channel(l1_channel),
      .error     (error)
  );

  // passes every check, with a symbol of 20 epochs in whole integrations of 4
  function automatic chan_cfg_t good_cfg();
    chan_cfg_t result;
    result = '0;
    result.lane.code_len = CHIP_IDX_W'(1023);
    result.lane.el_off = TAP_OFF_W'(100);
    result.lane.vel_off = TAP_OFF_W'(200);
    result.lane.int_len = EPOCH_W'(4);
    result.lane.sym_per_chip = SYM_PER_CHIP_W'(1);
    result.lane.lobe_ratio = LOBE_RATIO_W'(1);
    for (int code = 0; code < N_CODES; code++) begin
      result.lane.sec[code].base = SEC_IDX_W'(100);
      result.lane.sec[code].len  = SEC_LEN_W'(20);
    end
    result.lane.sym.mode = SYM_HISTOGRAM;
    result.lane.sym.len0 = SYM_LEN_W'(20);
    result.lane.sym.len1 = SYM_LEN_W'(20);
    return result;
  endfunction

  function automatic void add_case(input string name, input chan_cfg_t cfg_in, input logic l1_in,
                                   input cfg_err_t error_in);
    fail_case_t entry;
    entry.name = name;
    entry.cfg = cfg_in;
    entry.l1_channel = l1_in;
    entry.error = error_in;
    cases.push_back(entry);
  endfunction

  // one failing configuration per check, the synchronization checks first
  function automatic void build_cases();
    chan_cfg_t bad;

    bad = good_cfg();
    bad.lane.sym.len0 = SYM_LEN_W'(10);
    add_case("sync, int_len not dividing N0", bad, 1'b0, CFG_ERR_SYNC);

    bad = good_cfg();
    bad.lane.sym.mode = sym_mode_t'(2'd3);
    add_case("sync, mode 3", bad, 1'b0, CFG_ERR_SYNC);

    bad = good_cfg();
    bad.lane.split = 1'b1;
    bad.lane.sym.lobes = 1'b1;
    bad.lane.sym.mode = SYM_SECONDARY;
    bad.lane.sym.len1 = SYM_LEN_W'(6);
    add_case("sync, int_len not dividing N1", bad, 1'b0, CFG_ERR_SYNC);

    bad = good_cfg();
    bad.lane.altboc = 1'b1;
    add_case("stream", bad, 1'b1, CFG_ERR_STREAM);

    bad = good_cfg();
    bad.lane.sym_per_chip = '0;
    add_case("symbol rate", bad, 1'b0, CFG_ERR_SYM);

    bad = good_cfg();
    bad.lane.sec[N_CODES-1].base = SEC_IDX_W'(2040);
    add_case("secondary code", bad, 1'b0, CFG_ERR_SEC);

    bad = good_cfg();
    bad.lane.int_len = '0;
    add_case("integration length", bad, 1'b0, CFG_ERR_INT_LEN);

    bad = good_cfg();
    bad.lane.altboc = 1'b1;
    bad.lane.el_off = TAP_OFF_W'(ALTBOC_EL_OFF_MAX + 1);
    bad.lane.vel_off = TAP_OFF_W'(ALTBOC_EL_OFF_MAX + 1);
    add_case("altboc spacing", bad, 1'b0, CFG_ERR_ALTBOC_EL);

    bad = good_cfg();
    bad.lane.vel_off = TAP_OFF_W'(50);
    add_case("tap offsets", bad, 1'b0, CFG_ERR_TAP_OFF);

    bad = good_cfg();
    bad.lane.code_len = CHIP_IDX_W'(MIN_CODE_LEN - 1);
    add_case("code length", bad, 1'b0, CFG_ERR_CODE_LEN);

    // every check failing at once
    bad = good_cfg();
    bad.lane.code_len = '0;
    bad.lane.el_off = TAP_OFF_W'(TAP_OFF_MAX + 1);
    bad.lane.vel_off = TAP_OFF_W'(TAP_OFF_MAX);
    bad.lane.altboc = 1'b1;
    bad.lane.int_len = '0;
    bad.lane.sec[0].len = SEC_LEN_W'(SEC_BITS);
    bad.lane.sym_per_chip = '0;
    bad.lane.sym.mode = sym_mode_t'(2'd3);
    add_case("every check", bad, 1'b1, CFG_ERR_CODE_LEN);
  endfunction

  task automatic expect_error(input string step, input cfg_err_t expected,
                              input int unsigned count);
    repeat (count) begin
      @(posedge clk);
      #0.1;
      if (error !== expected) begin
        errors++;
        $error("%s: error %s, expected %s at cycle %0d", step, error.name(), expected.name(),
               cycle);
      end
    end
  endtask

  initial begin
    build_cases();
    cfg = good_cfg();
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    expect_error("after the first reset", CFG_OK, QuietCycles);

    foreach (cases[index]) begin
      // failing configuration in operation
      cfg <= cases[index].cfg;
      l1_channel <= cases[index].l1_channel;
      repeat (CheckLatency) @(posedge clk);
      expect_error(cases[index].name, cases[index].error, 3);

      // reset with the failing configuration still applied
      rst_n <= 1'b0;
      @(posedge clk);
      expect_error({cases[index].name, ", in reset"}, CFG_OK, ResetCycles);

      // release with a passing configuration
      cfg <= good_cfg();
      l1_channel <= 1'b0;
      rst_n <= 1'b1;
      expect_error({cases[index].name, ", after reset"}, CFG_OK, QuietCycles);
    end

    $display("%0d failing configurations, each cleared by a reset", cases.size());
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
