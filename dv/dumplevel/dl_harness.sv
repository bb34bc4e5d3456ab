module dl_harness;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;

  localparam int Lanes = 8;
  localparam int unsigned StdIn = 32'h8000_0000;
  localparam int unsigned StdOut = 32'h8000_0001;
  localparam int BatchLimitCycles = 2_000_000;

  typedef logic [$bits(dump_t)-1:0] dump_bits_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  rb_dump_if dump_port[Lanes] ();
  rb_disc_if disc_link ();
  rb_record_if record_port ();
  rb_nco_update_if loop_update ();
  rb_nco_update_if update_port ();
  rb_record_if symbol_port ();
  rb_init_if init_port ();
  rb_reg_if comb_regs ();
  rb_reg_if loop_regs ();
  rb_sec_rd_if sec_rd ();
  e5_mode_t e5_mode = E5_FULL_BAND;
  logic irq_lock;
  logic irq_coast_timeout;
  logic [SYNC_TOL_W-1:0] sync_tol_signed;
  logic [SYNC_TOL_W-1:0] sync_tol_magnitude;
  rb_sym_if sym_link ();

  // every channel is an E5 channel, so the sideband calibration applies to all
  rb_comb #(
      .LANES      (Lanes),
      .L1_CHANNELS(0)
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
      .update           (loop_update),
      .init             (init_port),
      .regs             (loop_regs),
      .irq_lock         (irq_lock),
      .irq_coast_timeout(irq_coast_timeout)
  );

  // the synchronization unit sits on the update path, as in the top
  rb_sync #(
      .CHANNELS(MAX_CHANNELS)
  ) u_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .disc         (disc_link),
      .loop_update  (loop_update),
      .update       (update_port),
      .record       (symbol_port),
      .sec_rd       (sec_rd),
      .symbols      (sym_link),
      .tol_signed   (sync_tol_signed),
      .tol_magnitude(sync_tol_magnitude)
  );

  assign symbol_port.ready = rst_n;

  // secondary memory: the trials carry no secondary codes, so every word reads as zero
  logic [1:0] sec_delay_q;

  always_ff @(posedge clk) begin
    if (!rst_n) sec_delay_q <= '0;
    else sec_delay_q <= {sec_delay_q[0], sec_rd.valid && sec_rd.ready};
  end

  assign sec_rd.ready = rst_n;
  assign sec_rd.resp_valid = sec_delay_q[1];
  assign sec_rd.resp_data = '0;

  // interrupt events
  int lock_events = 0;
  int coast_events = 0;

  always @(posedge clk) begin
    if (rst_n && irq_lock) lock_events <= lock_events + 1;
    if (rst_n && irq_coast_timeout) coast_events <= coast_events + 1;
  end

  // register accesses, one at a time, to the combiner or the loop
  logic                  reg_to_loop = 1'b0;
  logic                  reg_valid = 1'b0;
  logic                  reg_write = 1'b0;
  logic [REG_ADDR_W-1:0] reg_addr = '0;
  logic [          31:0] reg_wdata = '0;
  logic                  reg_ready;
  logic                  reg_resp_valid;
  logic                  reg_resp_err;
  logic [          31:0] reg_resp_rdata;

  assign comb_regs.req_valid = reg_valid && !reg_to_loop;
  assign loop_regs.req_valid = reg_valid && reg_to_loop;
  assign comb_regs.req_write = reg_write;
  assign loop_regs.req_write = reg_write;
  assign comb_regs.req_addr = reg_addr;
  assign loop_regs.req_addr = reg_addr;
  assign comb_regs.req_wdata = reg_wdata;
  assign loop_regs.req_wdata = reg_wdata;
  assign comb_regs.req_wstrb = 4'hF;
  assign loop_regs.req_wstrb = 4'hF;
  assign reg_ready = reg_to_loop ? loop_regs.req_ready : comb_regs.req_ready;
  assign reg_resp_valid = reg_to_loop ? loop_regs.resp_valid : comb_regs.resp_valid;
  assign reg_resp_err = reg_to_loop ? loop_regs.resp_err : comb_regs.resp_err;
  assign reg_resp_rdata = reg_to_loop ? loop_regs.resp_rdata : comb_regs.resp_rdata;

  task automatic reg_access(input bit to_loop, input bit write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    int waited = 0;
    @(negedge clk);
    reg_to_loop = to_loop;
    reg_valid   = 1'b1;
    reg_write   = write;
    reg_addr    = addr;
    reg_wdata   = wdata;
    @(posedge clk);
    while (!reg_ready) @(posedge clk);
    @(negedge clk);
    reg_valid = 1'b0;
    while (!reg_resp_valid) begin
      @(posedge clk);
      if (++waited > 1000) begin
        $display("test failed: no register answer for address %h", addr);
        $finish;
      end
    end
    if (reg_resp_err) begin
      $display("test failed: register access to %h answered with an error", addr);
      $finish;
    end
    rdata = reg_resp_rdata;
    @(negedge clk);
  endtask

  // lane queues
  dump_t lane_queue[Lanes][$];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    initial begin
      dump_port[lane].valid = 1'b0;
      dump_port[lane].dump  = '0;
      forever begin
        @(posedge clk);
        if (!rst_n || lane_queue[lane].size() == 0) continue;
        dump_port[lane].valid <= 1'b1;
        dump_port[lane].dump  <= lane_queue[lane].pop_front();
        do @(posedge clk); while (!dump_port[lane].ready);
        dump_port[lane].valid <= 1'b0;
      end
    end

    logic  held;
    dump_t held_dump;

    always @(posedge clk) begin
      held <= rst_n && dump_port[lane].valid && !dump_port[lane].ready;
      held_dump <= dump_port[lane].dump;
      if (held) begin
        a_lane_hold : assert (dump_port[lane].valid && dump_port[lane].dump == held_dump);
      end
    end
  end

  // start initializations
  typedef struct packed {
    logic [CH_W-1:0]   ch;
    logic [GEN_W-1:0]  gen;
    logic [RATE_W-1:0] carr_rate;
    logic [RATE_W-1:0] code_rate;
  } init_req_t;

  init_req_t init_queue[$];
  logic init_valid;
  init_req_t init_head;

  assign init_port.valid = init_valid;
  assign init_port.ch = init_head.ch;
  assign init_port.gen = init_head.gen;
  assign init_port.carr_rate = init_head.carr_rate;
  assign init_port.code_rate = init_head.code_rate;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_valid <= 1'b0;
    end else if (!init_valid || init_port.ready) begin
      if (init_queue.size() > 0) begin
        init_head  <= init_queue.pop_front();
        init_valid <= 1'b1;
      end else begin
        init_valid <= 1'b0;
      end
    end
  end

  // updates and records, always accepted
  nco_update_t update_seen[$];
  logic [2*BEAT_W-1:0] record_seen[$];
  logic [BEAT_W-1:0] beat_zero;
  int beat_index = 0;

  assign update_port.ready = rst_n;
  assign record_port.ready = rst_n;

  always @(posedge clk) begin
    if (rst_n && update_port.valid) update_seen.push_back(update_port.update);
    if (rst_n && record_port.valid) begin
      if (beat_index == 0) beat_zero <= record_port.data;
      if (beat_index == 1) record_seen.push_back({record_port.data, beat_zero});
      beat_index <= record_port.last ? 0 : beat_index + 1;
    end
  end

  // command loop on the standard input
  task automatic run_batch(input int expect_updates, input int expect_records);
    longint start = cycle;
    while (update_seen.size() < expect_updates || record_seen.size() < expect_records) begin
      @(posedge clk);
      if (cycle - start > BatchLimitCycles) begin
        $display(
            "test failed: batch stuck after %0d cycles, %0d of %0d updates, %0d of %0d records",
            cycle - start, update_seen.size(), expect_updates, record_seen.size(), expect_records);
        $finish;
      end
    end
    repeat (4) @(posedge clk);
    if (update_seen.size() != expect_updates || record_seen.size() != expect_records) begin
      $display("test failed: %0d updates and %0d records for %0d and %0d expected",
               update_seen.size(), record_seen.size(), expect_updates, expect_records);
      $finish;
    end
    foreach (update_seen[index]) $fwrite(StdOut, "U %h\n", update_seen[index]);
    foreach (record_seen[index]) $fwrite(StdOut, "R %h\n", record_seen[index]);
    $fwrite(StdOut, "E %0d %0d %0d\n", cycle, lock_events, coast_events);
    $fflush(StdOut);
    update_seen.delete();
    record_seen.delete();
  endtask

  initial begin
    string line;
    string command;
    int lane;
    int inits;
    int dumps;
    dump_bits_t bits;
    init_req_t request;
    logic [31:0] field_ch;
    logic [31:0] field_gen;
    logic [31:0] field_carr;
    logic [31:0] field_code;
    logic [31:0] field_addr;
    logic [31:0] field_data;

    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    inits = 0;
    dumps = 0;
    forever begin
      line = "";
      if ($fgets(line, StdIn) == 0) begin
        $display("test failed: input ended without a quit command");
        $finish;
      end
      command = line.substr(0, 0);
      if (command == "I") begin
        void'($sscanf(line, "I %h %h %h %h", field_ch, field_gen, field_carr, field_code));
        request.ch = field_ch[CH_W-1:0];
        request.gen = field_gen[GEN_W-1:0];
        request.carr_rate = field_carr;
        request.code_rate = field_code;
        @(negedge clk);
        init_queue.push_back(request);
        inits++;
      end else if (command == "D") begin
        void'($sscanf(line, "D %d %h", lane, bits));
        @(negedge clk);
        lane_queue[lane].push_back(dump_t'(bits));
        dumps++;
      end else if (command == "W" || command == "X") begin
        void'($sscanf(line.substr(4, line.len() - 1), "%h %h", field_addr, field_data));
        reg_access(line.substr(2, 2) == "l", command == "W", field_addr[REG_ADDR_W-1:0], field_data,
                   field_data);
        if (command == "X") begin
          $fwrite(StdOut, "V %h\n", field_data);
          $fflush(StdOut);
        end
      end else if (command == "G") begin
        run_batch(inits + dumps, dumps);
        inits = 0;
        dumps = 0;
      end else if (command == "M") begin
        e5_mode = line.substr(2, 2) == "1" ? E5_SIDEBAND : E5_FULL_BAND;
      end else if (command == "Q") begin
        $display("harness quit at cycle %0d", cycle);
        $finish;
      end
    end
  end

endmodule
