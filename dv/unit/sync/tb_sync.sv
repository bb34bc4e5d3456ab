module tb_sync;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;

  localparam int RecordBits = SYM_BEATS * BEAT_W;
  localparam int OfferCycles = 4;

  typedef logic [RecordBits-1:0] record_bits_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  rb_disc_if disc_link ();
  rb_nco_update_if loop_port ();
  rb_nco_update_if sched_port ();
  rb_record_if record_port ();
  rb_sec_rd_if sec_port ();
  logic [SYNC_EPOCHS_W-1:0] bit_epochs;
  logic [SYNC_WIN_W-1:0] bit_win;
  logic symbols_on;
  logic sec_on;

  rb_sync u_sync (
      .clk        (clk),
      .rst_n      (rst_n),
      .disc       (disc_link),
      .loop_update(loop_port),
      .update     (sched_port),
      .record     (record_port),
      .sec_rd     (sec_port),
      .bit_epochs (bit_epochs),
      .bit_win    (bit_win),
      .symbols_on (symbols_on),
      .sec_on     (sec_on)
  );

  // case files
  string case_dir;
  int request_count;
  int record_count;
  logic [3:0] request_kind[];
  logic [CH_W-1:0] request_ch[];
  logic [GEN_W-1:0] request_gen[];
  logic [15:0] request_sym_p[];
  logic [15:0] request_sym_dp[];
  logic [41:0] request_index[];
  logic [99:0] request_noise[];
  logic [EPOCH_W-1:0] request_length[];
  logic request_applied[];
  logic [EPOCH_W-1:0] request_move[];
  logic [SEC_IDX_W-1:0] request_sec_base[];
  logic [SEC_LEN_W-1:0] request_sec_len[];
  logic [SEC_IDX_W-1:0] request_sec_idx[];
  logic request_sec_lock[];
  logic [SEC_LEN_W-1:0] request_sec_move[];
  logic request_magnitude[];
  logic [15:0] request_sym_p0[];
  logic [CODE_WORD_W-1:0] secondary[MAX_CHANNELS*8];
  int sec_stall = 0;
  record_bits_t expect_record[];

  int errors = 0;
  int record_stall = 0;
  int update_stall = 0;
  int records_seen = 0;
  int updates_seen = 0;
  int beat_index = 0;
  int toggle_at = -1;
  nco_update_t update_expect[$];
  longint taken_at[$];

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic load_case();
    int fd;
    int epochs;
    int win;
    int symbols;
    int sec;
    logic [99:0] noise_word;
    record_bits_t record_word;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    void'($value$plusargs("RECORD_STALL=%d", record_stall));
    void'($value$plusargs("UPDATE_STALL=%d", update_stall));
    fd = $fopen({case_dir, "/settings.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open settings");
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            epochs,
            win,
            symbols,
            sec,
            request_count,
            record_count,
            toggle_at
        ) != 7) begin
      $fatal(1, "bad settings");
    end
    $fclose(fd);
    bit_epochs = SYNC_EPOCHS_W'(epochs);
    bit_win = SYNC_WIN_W'(win);
    symbols_on = symbols != 0;
    sec_on = sec != 0;
    void'($value$plusargs("SEC_STALL=%d", sec_stall));
    $readmemh({case_dir, "/secondary.hex"}, secondary);

    request_kind = new[request_count];
    request_ch = new[request_count];
    request_gen = new[request_count];
    request_sym_p = new[request_count];
    request_sym_dp = new[request_count];
    request_index = new[request_count];
    request_noise = new[request_count];
    request_length = new[request_count];
    request_applied = new[request_count];
    request_move = new[request_count];
    request_sec_base = new[request_count];
    request_sec_len = new[request_count];
    request_sec_idx = new[request_count];
    request_sec_lock = new[request_count];
    request_sec_move = new[request_count];
    request_magnitude = new[request_count];
    request_sym_p0 = new[request_count];
    // wide fields are scanned into plain variables and then copied, because one simulator leaves
    // a dynamic array element wider than 64 bits unwritten when it is the target of $fscanf
    fd = $fopen({case_dir, "/requests.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open requests");
    for (int index = 0; index < request_count; index++) begin
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
              request_kind[index],
              request_ch[index],
              request_gen[index],
              request_sym_p[index],
              request_sym_dp[index],
              request_index[index],
              request_length[index],
              request_applied[index],
              noise_word,
              request_move[index],
              request_sec_base[index],
              request_sec_len[index],
              request_sec_idx[index],
              request_sec_lock[index],
              request_sec_move[index],
              request_magnitude[index],
              request_sym_p0[index]
          ) != 17) begin
        $fatal(1, "short requests file");
      end
      request_noise[index] = noise_word;
    end
    $fclose(fd);

    expect_record = new[record_count];
    fd = $fopen({case_dir, "/records.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open records");
    for (int index = 0; index < record_count; index++) begin
      if ($fscanf(fd, "%h", record_word) != 1) $fatal(1, "short records file");
      expect_record[index] = record_word;
    end
    $fclose(fd);
  endtask

  // the loop's side: a set is taken, then answered; a start is answered alone
  task automatic drive_request(input int index);
    nco_update_t value;
    value = nco_update_t'(request_noise[index]);
    value.ch = request_ch[index];
    value.gen = request_gen[index];
    if (request_kind[index] == 4'd1) begin
      disc_t set;
      set = disc_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      set.ch = request_ch[index];
      set.gen = request_gen[index];
      set.chunk = request_index[index][41:10];
      set.offset = request_index[index][9:0];
      set.sym_p = request_sym_p[index];
      set.sym_dp = request_sym_dp[index];
      set.sym_p0 = request_sym_p0[index];
      set.int_len = request_length[index];
      set.sync_applied = request_applied[index];
      set.sec_base = request_sec_base[index];
      set.sec_len = request_sec_len[index];
      set.sec_idx = request_sec_idx[index];
      set.cfg.pll_type = request_magnitude[index] ? PLL_COSTAS : PLL_FOUR_QUAD;
      disc_link.disc  <= set;
      disc_link.valid <= 1'b1;
      repeat ($urandom_range(0, 2)) @(posedge clk);
      disc_link.ready <= 1'b1;
      @(posedge clk);
      disc_link.valid <= 1'b0;
      disc_link.ready <= 1'b0;
      disc_link.disc  <= disc_t'({$urandom(), $urandom()});
      repeat ($urandom_range(2, 19)) @(posedge clk);
    end else begin
      // a set offered but not taken is not a request
      disc_link.valid <= $urandom_range(0, 1);
      repeat ($urandom_range(1, 3)) @(posedge clk);
      disc_link.valid <= 1'b0;
    end
    if (request_move[index] != '0) begin
      nco_update_t moved;
      moved = value;
      moved.ctl.sync_toggle = !value.ctl.sync_toggle;
      moved.ctl.epoch_delta = request_move[index];
      moved.ctl.sec_delta = '0;
      update_expect.push_back(moved);
    end else if (request_sec_lock[index]) begin
      nco_update_t moved;
      moved = value;
      moved.ctl.sync_toggle = !value.ctl.sync_toggle;
      moved.ctl.epoch_delta = '0;
      moved.ctl.sec_delta = '0;
      moved.ctl.sec_delta[CODE_LOBE0_PILOT] = request_sec_move[index];
      update_expect.push_back(moved);
    end else begin
      update_expect.push_back(value);
    end
    loop_port.valid  <= 1'b1;
    loop_port.update <= value;
    do @(posedge clk); while (!loop_port.ready);
    taken_at.push_back(cycle);
    loop_port.valid  <= 1'b0;
    loop_port.update <= nco_update_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  // scheduler side
  always @(posedge clk) begin
    sched_port.ready <= ($urandom_range(99) >= update_stall);
    if (rst_n && sched_port.valid && sched_port.ready) begin
      updates_seen++;
      if (update_expect.size() == 0) begin
        fail("update with none expected");
      end else begin
        nco_update_t want;
        longint taken;
        want  = update_expect.pop_front();
        taken = taken_at.pop_front();
        if (sched_port.update !== want) begin
          fail($sformatf("update %0d: got %h expected %h", updates_seen, sched_port.update, want));
        end
        if (cycle - taken < OfferCycles) fail("update offered early");
      end
    end
  end

  // record sink
  record_bits_t beats;

  always @(posedge clk) begin
    record_port.ready <= ($urandom_range(99) >= record_stall);
    if (rst_n && record_port.valid && record_port.ready) begin
      beats[beat_index*BEAT_W+:BEAT_W] = record_port.data;
      if (record_port.ring != RING_SYM) fail("record on the wrong ring");
      if (record_port.last != (beat_index == SYM_BEATS - 1)) fail("record last misplaced");
      beat_index++;
      if (record_port.last) begin
        beat_index = 0;
        if (records_seen >= record_count) begin
          fail("unexpected record");
        end else if (beats !== expect_record[records_seen]) begin
          fail($sformatf(
               "record %0d: got %h expected %h", records_seen, beats, expect_record[records_seen]));
        end
        records_seen++;
      end
    end
  end

  // secondary memory, answered two cycles after a read is taken
  logic [CODE_WORD_W-1:0] sec_word_q[2];
  logic sec_taken_q[2];

  always @(posedge clk) begin
    sec_port.ready <= rst_n && ($urandom_range(99) >= sec_stall);
    sec_taken_q[0] <= sec_port.valid && sec_port.ready;
    sec_word_q[0]  <= secondary[8*int'(sec_port.ch)+int'(sec_port.word)];
    sec_taken_q[1] <= sec_taken_q[0];
    sec_word_q[1]  <= sec_word_q[0];
  end

  assign sec_port.resp_valid = sec_taken_q[1];
  assign sec_port.resp_data  = sec_word_q[1];

  // nothing leaves while in reset
  always @(posedge clk) begin
    if (!rst_n && (sched_port.valid || record_port.valid || loop_port.ready)) begin
      fail("activity during reset");
    end
  end

  initial begin
    longint limit;
    limit = 5000000;
    wait (cycle > limit);
    $fatal(1, "watchdog after %0d cycles", limit);
  end

  initial begin
    disc_link.valid = 1'b0;
    disc_link.ready = 1'b0;
    disc_link.disc = '0;
    disc_link.clear = 1'b0;
    disc_link.clear_ch = '0;
    loop_port.valid = 1'b0;
    loop_port.update = '0;
    load_case();
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int index = 0; index < request_count; index++) begin
      // a settings change applies from the next update taken
      if (index == toggle_at) symbols_on <= !symbols_on;
      drive_request(index);
    end
    while (update_expect.size() != 0 || records_seen != record_count) begin
      @(posedge clk);
      if (cycle > 4000000) break;
    end
    repeat (20) @(posedge clk);
    $display("requests %0d, updates %0d, records %0d of %0d", request_count, updates_seen,
             records_seen, record_count);
    if (errors == 0 && updates_seen == request_count && records_seen == record_count) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
