module tb_acq;
  timeunit 1ns; timeprecision 1ps;

  import rb_pkg::*;
  import rb_acq_pkg::*;

  // testbench state starts at its declaration and is updated with blocking
  // assignments in clocked processes on purpose
  // verilator lint_off PROCASSINIT
  // verilator lint_off BLKSEQ

  localparam int RingWords = 1 << 17;
  localparam int MaxCodeLen = 16384;
  localparam int MaxCells = 1 << 20;
  localparam int RingLatency = 4;
  localparam int ChipLatency = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  int cycle = 0;
  string case_dir = "cases";
  int stall_percent = 0;
  int word_period = 40;
  int overrun_at = 0;
  int abort_at = 0;
  int cycles_max = 0;
  int reads = 0;
  logic [7:0] expected_flags = 8'h01;

  always #1.222 clk = ~clk;
  always @(posedge clk) cycle++;

  rb_reg_if regs ();
  rb_ring_rd_if snap_rd ();
  rb_ring_status_if ring_status ();
  rb_chip_if chip ();
  rb_record_if record ();
  logic snapshot_active;
  logic irq_done;

  rb_acq u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs),
      .snap_rd        (snap_rd),
      .ring_status    (ring_status),
      .chip           (chip),
      .record         (record),
      .snapshot_active(snapshot_active),
      .irq_done       (irq_done)
  );

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  // stimulus files
  logic [255:0] ring_mem[RingWords];
  logic code_bits[MaxCodeLen];
  logic [7:0] snapshot_mem[SNAP_SAMPLES];
  logic [31:0] power_mem[MaxCells];
  logic [127:0] record_mem[4];
  logic [127:0] record_mask[4];
  int code_len = 0;
  int stream = 0;
  int snapshot_words = 0;

  // register bus
  task automatic reg_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            output logic err, output logic [31:0] rdata);
    regs.req_valid <= 1'b1;
    regs.req_write <= write;
    regs.req_addr  <= addr;
    regs.req_wdata <= data;
    regs.req_wstrb <= 4'hF;
    do @(posedge clk); while (!regs.req_ready);
    regs.req_valid <= 1'b0;
    do @(posedge clk); while (!regs.resp_valid);
    err   = regs.resp_err;
    rdata = regs.resp_rdata;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic expect_err);
    logic err;
    logic [31:0] rdata;
    reg_access(1'b1, addr, data, err, rdata);
    if (err !== expect_err) fail($sformatf("write %h of %h answered err %b", addr, data, err));
    if (addr == 16'h2 && !expect_err) begin
      stream = int'(data[1:0]);
      snapshot_words = data[27:16] == 0 ? 2048 : int'(data[27:16]);
    end
    if (addr == 16'h5 && !expect_err) code_len = int'(data[13:0]);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    reg_access(1'b0, addr, '0, err, data);
    if (err) fail($sformatf("read %h answered with an error", addr));
  endtask

  // ring: stream counts advance one word every word_period cycles
  logic [SCOUNT_W-1:0] written = '0;
  int word_timer = 0;

  always_comb begin
    for (int index = 0; index < N_STREAMS; index++) begin
      ring_status.written[index] = written;
      ring_status.origin[index]  = '0;
    end
    ring_status.running = '1;
    ring_status.restart = '0;
    ring_status.e5_mode = E5_FULL_BAND;
  end

  always @(posedge clk) begin
    if (written != 0 && ++word_timer >= word_period) begin
      word_timer = 0;
      written <= written + SCOUNT_W'(32);
    end
  end

  // ring read port: two queued requests, answers in order after a few cycles
  logic [WPOS_W-1:0] ring_queue[$];
  int ring_due[$];
  int snap_checked = 0;

  always @(posedge clk) begin
    snap_rd.resp_valid <= 1'b0;
    if (ring_due.size() > 0 && ring_due[0] <= cycle) begin
      logic [WPOS_W-1:0] position;
      position = ring_queue.pop_front();
      void'(ring_due.pop_front());
      if (position >= written[SCOUNT_W-1:5])
        fail($sformatf("ring word %0d read before written", position));
      snap_rd.resp_valid <= 1'b1;
      reads++;
      snap_rd.resp_data <= ring_mem[position%RingWords];
      snap_rd.resp_overrun <= overrun_at != 0 && reads == overrun_at;
    end
    if (snap_rd.req_valid && snap_rd.req_ready) begin
      if (snap_rd.req_stream !== stream_t'(stream)) fail("snapshot read of the wrong stream");
      ring_queue.push_back(snap_rd.req_wpos);
      ring_due.push_back(cycle + RingLatency + $urandom_range(stall_percent > 0 ? 6 : 0));
    end
    snap_rd.req_ready <= rst_n && ring_queue.size() < 2;
  end

  // chip port: one window at a time, beats of the pilot code
  int   chip_start = 0;
  int   chip_beats = 0;
  int   chip_sent = 0;
  int   chip_wait = 0;
  logic chip_busy = 1'b0;

  always @(posedge clk) begin
    chip.beat_valid <= 1'b0;
    chip.beat_last  <= 1'b0;
    if (chip_busy) begin
      if (chip_wait > 0) begin
        chip_wait--;
      end else if (stall_percent == 0 || $urandom_range(99) >= stall_percent) begin
        logic [31:0] beat;
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          beat[bit_index] = code_bits[(chip_start+32*chip_sent+bit_index)%code_len];
        end
        chip.beat_valid <= 1'b1;
        chip.beat_pilot <= beat;
        chip.beat_data <= '0;
        chip.next_pilot_lfsr <= '0;
        chip.next_data_lfsr <= '0;
        chip_sent++;
        if (chip_sent == chip_beats) begin
          chip.beat_last <= 1'b1;
          chip_busy = 1'b0;
        end
      end
    end
    if (chip.req_valid && chip.req_ready) begin
      if (chip.req_data_en !== 1'b0) fail("acquisition asked for a data code");
      chip_start = int'(chip.req_start);
      chip_beats = chip.req_beats == 0 ? 16 : int'(chip.req_beats);
      chip_sent  = 0;
      chip_wait  = ChipLatency;
      chip_busy  = 1'b1;
    end
    chip.req_ready <= rst_n && !chip_busy;
  end

  // snapshot words as they are stored
  always @(posedge clk) begin
    if (rst_n && u_dut.u_snap.store) begin
      for (int lane = 0; lane < 32; lane++) begin
        int index;
        index = 32 * int'(u_dut.u_snap.stored_q) + lane;
        if (u_dut.u_snap.store_data[8*lane+:8] !== snapshot_mem[index]) begin
          fail($sformatf(
               "snapshot sample %0d: got %h, expected %h",
               index,
               u_dut.u_snap.store_data[8*lane+:8],
               snapshot_mem[index]
               ));
        end
      end
      snap_checked += 32;
    end
  end

  // optional trace of the transform input
  int dump_file = 0;

  always @(posedge clk) begin
    if (dump_file != 0 && u_dut.fft_advance) begin
      $fdisplay(dump_file, "%0d %0d %0d", u_dut.fft_in_tag.kind, $signed(u_dut.fft_in_data.re),
                $signed(u_dut.fft_in_data.im));
    end
  end

  // cell powers in offer order
  int cells = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.offer_valid) begin
      if (u_dut.offer.power !== power_mem[cells]) begin
        fail($sformatf(
             "cell %0d (tau %0d, bin %0d, hyp %0d): power %h, expected %h",
             cells,
             u_dut.offer.tau,
             u_dut.offer.bin,
             u_dut.offer.hyp,
             u_dut.offer.power,
             power_mem[cells]
             ));
      end
      cells++;
    end
  end

  // record sink with random backpressure
  int beats = 0;
  int irqs = 0;

  always @(posedge clk) begin
    record.ready <= rst_n && (stall_percent == 0 || $urandom_range(99) >= stall_percent);
    if (irq_done) irqs++;
    if (record.valid && record.ready) begin
      if (record.ring !== RING_ACQ) fail("record on the wrong ring");
      if (record.last !== (beats == 3))
        fail($sformatf("record beat %0d: last %b", beats, record.last));
      if (((record.data ^ record_mem[beats]) & record_mask[beats]) !== '0) begin
        fail($sformatf(
             "record beat %0d: got %h, expected %h under mask %h",
             beats,
             record.data,
             record_mem[beats],
             record_mask[beats]
             ));
      end
      $display("record beat %0d: %h", beats, record.data);
      beats++;
    end
  end

  // register script
  task automatic run_script();
    int file;
    string command;
    int addr;
    int data;
    file = $fopen({case_dir, "/regs.txt"}, "r");
    if (file == 0) $fatal(1, "no regs.txt in %s", case_dir);
    while ($fscanf(
        file, "%s", command
    ) == 1) begin
      if (command == "wr") begin
        void'($fscanf(file, "%h %h", addr, data));
        reg_write(16'(addr), 32'(data), 1'b0);
      end else if (command == "written") begin
        void'($fscanf(file, "%h", data));
        written = SCOUNT_W'(data);
      end else if (command == "go") begin
        reg_write(16'h0, 32'h1, 1'b0);
      end else if (command.substr(0, 1) == "//") begin
        void'($fgets(command, file));
      end else begin
        $fatal(1, "unknown line %s in regs.txt", command);
      end
    end
    $fclose(file);
  endtask

  // data lines of a hex file, so that the cell count does not rest on
  // unloaded words reading as unknown, which a two-state simulator lacks
  function automatic int hex_lines(string path);
    int file;
    int count;
    string line;
    count = 0;
    file  = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() > 1 && line.substr(0, 1) != "//") count++;
    end
    $fclose(file);
    return count;
  endfunction

  initial begin
    logic [31:0] status;
    logic [31:0] cycles;
    int start_cycle;
    void'($value$plusargs("CASE_DIR=%s", case_dir));
    void'($value$plusargs("STALL=%d", stall_percent));
    void'($value$plusargs("OVERRUN_AT=%d", overrun_at));
    void'($value$plusargs("ABORT_AT=%d", abort_at));
    void'($value$plusargs("CYCLES_MAX=%d", cycles_max));
    if ($test$plusargs("DUMP")) dump_file = $fopen("fft_in.txt", "w");
    $readmemh({case_dir, "/ring_words.hex"}, ring_mem);
    $readmemh({case_dir, "/code_bits.hex"}, code_bits);
    $readmemh({case_dir, "/snapshot.hex"}, snapshot_mem);
    $readmemh({case_dir, "/powers.hex"}, power_mem);
    $readmemh({case_dir, "/record.hex"}, record_mem);
    $readmemh({case_dir, "/record_mask.hex"}, record_mask);

    // an ended search defines only the header, s0 and stream
    if (overrun_at != 0 || abort_at != 0) begin
      expected_flags = overrun_at != 0 ? 8'h04 : 8'h02;
      record_mem[0][63:56] = expected_flags;
      for (int beat = 1; beat < 4; beat++) record_mask[beat] = '0;
    end
    regs.req_valid = 1'b0;
    snap_rd.resp_valid = 1'b0;
    snap_rd.req_ready = 1'b0;
    chip.req_ready = 1'b0;
    chip.beat_valid = 1'b0;
    chip.beat_last = 1'b0;

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // refusals out of reset: unmapped, read-only, a partial write, a start
    // without a shape and a search of a snapshot never taken
    begin
      logic err;
      logic [31:0] rdata;
      reg_access(1'b0, 16'h12, '0, err, rdata);
      if (!err) fail("read of an unmapped address answered OKAY");
      reg_access(1'b0, 16'h100, '0, err, rdata);
      if (!err) fail("read beyond the range answered OKAY");
      reg_write(16'h1, 32'h0, 1'b1);
      reg_write(16'h11, 32'h0, 1'b1);
      reg_write(16'h0, 32'h1, 1'b1);
      reg_write(16'h0, 32'h5, 1'b1);
      reg_write(16'h0, 32'h2, 1'b0);
      regs.req_valid <= 1'b1;
      regs.req_write <= 1'b1;
      regs.req_addr  <= 16'h3;
      regs.req_wdata <= 32'hFFFF_FFFF;
      regs.req_wstrb <= 4'h3;
      do @(posedge clk); while (!regs.req_ready);
      regs.req_valid <= 1'b0;
      do @(posedge clk); while (!regs.resp_valid);
      if (!regs.resp_err) fail("partial write answered OKAY");
      reg_read(16'h3, rdata);
      if (rdata != 0) fail("refused writes changed SNAP_FREQ");
      reg_read(16'h1, rdata);
      if (rdata != 0) fail($sformatf("STATUS %h out of reset", rdata));

      // a period no longer than the code is refused
      reg_write(16'h4, 32'h0000_0100, 1'b0);
      reg_write(16'h5, 32'd600, 1'b0);
      reg_write(16'h6, 32'd600, 1'b0);
      reg_write(16'h9, 32'h0001_0101, 1'b0);
      reg_write(16'he, 32'd1, 1'b0);
      reg_write(16'h0, 32'h1, 1'b1);
      reg_read(16'h1, rdata);
      if (rdata[0]) fail("a search started with M equal to L");
    end

    run_script();
    start_cycle = cycle;

    // a second start while busy is refused
    reg_write(16'h0, 32'h1, 1'b1);
    reg_write(16'h2, 32'h0, 1'b1);

    if (abort_at != 0) begin
      repeat (abort_at) @(posedge clk);
      reg_write(16'h0, 32'h2, 1'b0);
    end

    do begin
      repeat (500) @(posedge clk);
      reg_read(16'h1, status);
    end while (status[0] && cycle - start_cycle < 4_000_000);
    repeat (20) @(posedge clk);

    $display("search: %0d core cycles, %0d cells, %0d snapshot samples checked",
             cycle - start_cycle, cells, snap_checked);
    if (status[0]) fail("search did not end");
    if (beats != 4) fail($sformatf("%0d record beats", beats));
    if (irqs != 1) fail($sformatf("%0d done interrupts", irqs));
    if (cycles_max != 0) begin
      reg_read(16'h11, cycles);
      if (cycles > 32'(cycles_max)) fail($sformatf("CYCLES %0d above %0d", cycles, cycles_max));
    end
    if (expected_flags == 8'h01) begin
      if (snap_checked != 32 * snapshot_words) fail("snapshot not stored whole");
      if (cells != hex_lines({case_dir, "/powers.hex"}))
        fail($sformatf("%0d cells offered of %0d", cells, hex_lines({case_dir, "/powers.hex"})));
    end else if (overrun_at != 0) begin
      // a lost snapshot is not valid, so a search of it is refused
      if (status[3]) fail("snapshot valid after a loss");
      reg_write(16'h0, 32'h5, 1'b1);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
