module tb_intake;
  import rb_pkg::*;

  localparam realtime FeHalfPeriod = 6.109ns;
  localparam realtime CoreHalfPeriod = 1.222ns;
  localparam int unsigned MaxCycles = 1 << 20;
  localparam int unsigned ConfigureLimit = 20000;
  localparam int unsigned AnswerLimit = 64;
  localparam int unsigned CrossingLimit = 32;

  typedef struct {
    longint unsigned tick;
    logic [7:0] expected;
    bit check;
  } ref_sample_t;

  // clocks and resets
  logic fe_clk = 1'b0;
  logic core_clk = 1'b0;
  logic fe_rst_n = 1'b0;
  logic core_rst_n = 1'b0;

  always #(FeHalfPeriod) fe_clk = ~fe_clk;
  always #(CoreHalfPeriod) core_clk = ~core_clk;

  // ports
  logic l1_valid = 1'b0;
  logic [SAMPLE_W-1:0] l1_i = '0;
  logic [SAMPLE_W-1:0] l1_q = '0;
  logic e5_valid = 1'b0;
  logic [SAMPLE_W-1:0] e5_i = '0;
  logic [SAMPLE_W-1:0] e5_q = '0;
  logic e5_sb = 1'b0;
  logic [7:0] agc_l1_gain;
  logic [7:0] agc_e5a_gain;
  logic [7:0] agc_e5b_gain;
  logic [TICK_W-1:0] fe_tick;
  e5_mode_t cfg_e5_mode = E5_FULL_BAND;
  logic cfg_req = 1'b0;
  e5_mode_t fe_e5_mode;
  logic fe_configured;
  logic [31:0] l1_drop_count;
  logic [31:0] e5_drop_count;

  rb_group_if l1_group ();
  rb_group_if e5_group ();
  rb_reg_if reg_bus ();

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
      .reg_bus      (reg_bus)
  );

  // stimulus, one word a cycle: codes, expected codes, flags
  logic [39:0] stimulus[MaxCycles];
  int unsigned next_cycle = 0;
  int errors = 0;
  longint unsigned checked = 0;
  longint unsigned expected_checks = 0;
  int fe_epoch = 0;
  bit e5_sideband = 1'b0;

  ref_sample_t ref_list[N_STREAMS][$];
  int ref_epoch[N_STREAMS];
  int position[N_STREAMS];
  bit bound[N_STREAMS];
  logic [7:0] gain_log[3][$];
  logic [7:0] gain_last[3];
  longint unsigned fe_cycles = 0;

  always @(posedge fe_clk) fe_cycles++;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // sample driver: ports change at the falling edge, where fe_tick already
  // shows the cycle whose rising edge takes the sample
  task automatic drive(int unsigned cycles);
    logic [39:0] word;
    stream_t e5_stream;
    repeat (cycles) begin
      if (next_cycle >= MaxCycles) $fatal(1, "stimulus runs past its file");
      word = stimulus[next_cycle];
      next_cycle++;
      @(negedge fe_clk);
      l1_valid = word[32];
      {l1_q, l1_i} = word[7:0];
      e5_valid = word[33];
      e5_sb = word[34];
      {e5_q, e5_i} = word[15:8];
      e5_stream = !e5_sideband ? STREAM_E5 : (word[34] ? STREAM_E5U : STREAM_E5L);
      if (fe_rst_n) begin
        if (word[32]) push(STREAM_L1, word[23:16], word[35]);
        if (word[33]) push(e5_stream, word[31:24], word[36]);
      end
    end
    @(negedge fe_clk);
    l1_valid = 1'b0;
    e5_valid = 1'b0;
  endtask

  // the port takes the sample at the next edge, stamped with the tick of that cycle
  function automatic void push(stream_t stream, logic [7:0] expected, bit check);
    if (ref_epoch[stream] != fe_epoch) begin
      ref_list[stream].delete();
      ref_epoch[stream] = fe_epoch;
      bound[stream] = 1'b0;
    end
    ref_list[stream].push_back('{longint'(fe_tick), expected, check});
    if (check) expected_checks++;
  endfunction

  // group checker
  task automatic check_group(group_t group);
    int stream = int'(group.stream);
    int start;
    if (group.restart || !bound[stream]) begin
      start = -1;
      for (int index = 0; index < ref_list[stream].size(); index++) begin
        if (ref_list[stream][index].tick == group.tick) begin
          start = index;
          break;
        end
      end
      if (start < 0) begin
        fail($sformatf("stream %0d group at tick %0d matches no driven sample", stream, group.tick
             ));
        return;
      end
      position[stream] = start;
      bound[stream] = 1'b1;
    end
    if (position[stream] + int'(GROUP_SAMPLES) > ref_list[stream].size()) begin
      fail($sformatf("stream %0d group at tick %0d runs past the driven samples", stream, group.tick
           ));
      return;
    end
    if (ref_list[stream][position[stream]].tick != group.tick) begin
      fail($sformatf(
           "stream %0d group tick %0d, expected %0d",
           stream,
           group.tick,
           ref_list[stream][position[stream]].tick
           ));
    end
    for (int k = 0; k < int'(GROUP_SAMPLES); k++) begin
      ref_sample_t entry = ref_list[stream][position[stream]+k];
      logic [7:0] got = group.samples[8*k+:8];
      if (entry.check) begin
        checked++;
        if (got !== entry.expected) begin
          fail($sformatf(
               "stream %0d tick %0d: code %02h, expected %02h",
               stream,
               entry.tick,
               got,
               entry.expected
               ));
        end
      end
    end
    position[stream] += GROUP_SAMPLES;
  endtask

  assign l1_group.ready = 1'b1;
  assign e5_group.ready = 1'b1;

  always @(posedge core_clk) begin
    if (core_rst_n && l1_group.valid) check_group(l1_group.group);
    if (core_rst_n && e5_group.valid) check_group(e5_group.group);
  end

  // gain word log
  always @(posedge fe_clk) begin
    logic [7:0] now[3];
    now = '{agc_l1_gain, agc_e5a_gain, agc_e5b_gain};
    for (int path = 0; path < 3; path++) begin
      if (fe_rst_n && now[path] !== gain_last[path]) gain_log[path].push_back(now[path]);
      gain_last[path] = now[path];
    end
  end

  // register bus
  task automatic reg_access(input bit write, input int unsigned address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    int waited = 0;
    @(posedge core_clk);
    reg_bus.req_valid <= 1'b1;
    reg_bus.req_write <= write;
    reg_bus.req_addr  <= REG_ADDR_W'(address >> 2);
    reg_bus.req_wdata <= data;
    reg_bus.req_wstrb <= strobe;
    do @(posedge core_clk); while (!reg_bus.req_ready);
    reg_bus.req_valid <= 1'b0;
    while (!reg_bus.resp_valid) begin
      @(posedge core_clk);
      waited++;
      if (waited > AnswerLimit) $fatal(1, "register access at %05h never answered", address);
    end
    rdata = reg_bus.resp_rdata;
    error = reg_bus.resp_err;
  endtask

  task automatic reg_write(int unsigned address, logic [31:0] data, logic [3:0] strobe,
                           bit expect_error);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, address, data, strobe, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("write of %08h to %05h answered error %0d", data, address, error));
    end
  endtask

  task automatic reg_read(int unsigned address, logic [31:0] expected, logic [31:0] mask,
                          bit expect_error);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b0, address, '0, '0, rdata, error);
    if (error != expect_error) fail($sformatf("read of %05h answered error %0d", address, error));
    else if (((rdata ^ expected) & mask) != 0) begin
      fail($sformatf(
           "read of %05h gave %08h, expected %08h under mask %08h", address, rdata, expected, mask
           ));
    end
  endtask

  task automatic wait_configured();
    int waited = 0;
    while (!(core_rst_n && fe_configured)) begin
      @(posedge core_clk);
      waited++;
      if (waited > ConfigureLimit) $fatal(1, "front end never acknowledged its configuration");
    end
  endtask

  task automatic set_mode(e5_mode_t mode);
    @(posedge core_clk);
    cfg_req <= 1'b1;
    cfg_e5_mode <= mode;
    @(posedge core_clk);
    cfg_req <= 1'b0;
    repeat (4) @(posedge core_clk);
    wait_configured();
    e5_sideband = mode == E5_SIDEBAND;
    repeat (16) @(posedge fe_clk);
  endtask

  task automatic fe_reset(int unsigned cycles);
    fork
      begin
        fe_rst_n <= 1'b0;
        repeat (cycles) @(posedge fe_clk);
        fe_rst_n <= 1'b1;
        fe_epoch++;
      end
      drive(cycles);
    join
  endtask

  // the core side drops groups until the front end acknowledges again, so
  // every stream binds afresh by tick
  task automatic core_reset(int unsigned cycles, int unsigned sample_cycles);
    fork
      begin
        @(posedge core_clk);
        core_rst_n <= 1'b0;
        for (int stream = 0; stream < int'(N_STREAMS); stream++) bound[stream] = 1'b0;
        repeat (cycles) @(posedge core_clk);
        core_rst_n <= 1'b1;
      end
      drive(sample_cycles);
    join
  endtask

  // a register write while the front end is in reset
  task automatic fe_reset_write(int unsigned cycles, int unsigned address, logic [31:0] data);
    fork
      fe_reset(cycles);
      begin
        repeat (2) @(posedge fe_clk);
        reg_write(address, data, 4'hF, 1'b0);
      end
    join
  endtask

  // a write of a path's AGC register must reach its gain port, and the port's
  // value its status copy, each within the crossing bound
  task automatic crossing_latency(int unsigned address, logic [31:0] data, int path);
    logic [7:0] value = data[23:16];
    logic [7:0] ports[3];
    logic [31:0] rdata;
    bit error;
    longint unsigned start;
    longint unsigned forward;
    reg_write(address, data, 4'hF, 1'b0);
    start = fe_cycles;
    do begin
      @(posedge fe_clk);
      ports = '{agc_l1_gain, agc_e5a_gain, agc_e5b_gain};
    end while (ports[path] != value && fe_cycles - start < 4 * CrossingLimit);
    if (fe_cycles - start > CrossingLimit) begin
      fail($sformatf("write reached gain port %0d after %0d fe cycles", path, fe_cycles - start));
    end
    forward = fe_cycles - start;
    start   = fe_cycles;
    do begin
      reg_access(1'b0, address + 32'h24, '0, '0, rdata, error);
    end while (rdata[7:0] != value && fe_cycles - start < 4 * CrossingLimit);
    if (fe_cycles - start > CrossingLimit) begin
      fail($sformatf("gain %0d reached its status copy after %0d fe cycles", path, fe_cycles - start
           ));
    end
    $display("intake: gain %0d took %0d fe cycles from the write and %0d back to the status copy",
             path, forward, fe_cycles - start);
  endtask

  task automatic check_gains(int path, int count, int handle);
    logic [7:0] value;
    int found;
    for (int k = 0; k < count; k++) begin
      found = $fscanf(handle, "%h", value);
      if (found != 1) $fatal(1, "script: unreadable gain list");
      if (k >= gain_log[path].size()) begin
        fail($sformatf(
             "gain %0d: %0d changes seen, %0d expected", path, gain_log[path].size(), count));
        break;
      end
      if (gain_log[path][k] !== value) begin
        fail($sformatf(
             "gain %0d change %0d is %02h, expected %02h", path, k, gain_log[path][k], value));
      end
    end
    if (gain_log[path].size() > count) begin
      fail($sformatf("gain %0d: %0d changes seen, %0d expected", path, gain_log[path].size(), count
           ));
    end
  endtask

  // script
  task automatic run_script();
    int handle;
    string command;
    int found;
    int unsigned first;
    int unsigned second;
    logic [31:0] data;
    logic [31:0] mask;
    handle = $fopen("script.txt", "r");
    if (handle == 0) $fatal(1, "no script.txt");
    forever begin
      found = $fscanf(handle, "%s", command);
      if (found != 1) $fatal(1, "script ends without E");
      case (command)
        "S": begin
          found = $fscanf(handle, "%d", first);
          drive(first);
        end
        "I": begin
          found = $fscanf(handle, "%d", first);
          repeat (first) @(posedge fe_clk);
        end
        "W": begin
          found = $fscanf(handle, "%h %h %h %d", first, data, mask, second);
          reg_write(first, data, mask[3:0], second[0]);
        end
        "R": begin
          found = $fscanf(handle, "%h %h %h %d", first, data, mask, second);
          reg_read(first, data, mask, second[0]);
        end
        "M": begin
          found = $fscanf(handle, "%d", first);
          set_mode(e5_mode_t'(first[0]));
        end
        "F": begin
          found = $fscanf(handle, "%d", first);
          fe_reset(first);
        end
        "K": begin
          found = $fscanf(handle, "%d %d", first, second);
          core_reset(first, second);
        end
        "P": begin
          found = $fscanf(handle, "%d %h %h", first, second, data);
          fe_reset_write(first, second, data);
        end
        "L": begin
          found = $fscanf(handle, "%h %h %d", first, data, second);
          crossing_latency(first, data, int'(second));
        end
        "C": wait_configured();
        "G": begin
          found = $fscanf(handle, "%d %d", first, second);
          check_gains(int'(first), int'(second), handle);
        end
        "E": break;
        default: $fatal(1, "script: unknown command %s", command);
      endcase
      if (found < 1) $fatal(1, "script: command %s lacks its arguments", command);
    end
    $fclose(handle);
  endtask

  initial begin
    int handle;
    reg_bus.req_valid = 1'b0;
    reg_bus.req_write = 1'b0;
    reg_bus.req_addr  = '0;
    reg_bus.req_wdata = '0;
    reg_bus.req_wstrb = '0;
    for (int stream = 0; stream < int'(N_STREAMS); stream++) begin
      ref_epoch[stream] = 0;
      position[stream] = 0;
      bound[stream] = 1'b0;
    end
    handle = $fopen("stimulus.hex", "r");
    if (handle == 0) $fatal(1, "no stimulus.hex");
    $fclose(handle);
    $readmemh("stimulus.hex", stimulus);
    repeat (8) @(posedge core_clk);
    core_rst_n <= 1'b1;
    repeat (8) @(posedge fe_clk);
    fe_rst_n <= 1'b1;
    wait_configured();
    repeat (16) @(posedge fe_clk);
    run_script();
    repeat (400) @(posedge fe_clk);
    if (checked != expected_checks) begin
      fail($sformatf("%0d of %0d checked samples reached the core", checked, expected_checks));
    end
    $display("intake: %0d samples checked, %0d driven cycles", checked, next_cycle);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
