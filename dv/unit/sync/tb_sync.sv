module tb_sync #(
    parameter int unsigned CHANNELS = 80
);
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;

  localparam int RecordBits = SYM_BEATS * BEAT_W;
  localparam int ItemBits = $bits(sym_item_t);
  localparam int OfferCycles = 6;
  localparam int RecordCycles = 2;
  localparam int Fields = 34;

  typedef logic [RecordBits-1:0] record_bits_t;

  // one line of the request file
  typedef struct {
    logic [3:0]           kind;
    logic [CH_W-1:0]      ch;
    logic [GEN_W-1:0]     gen;
    int                   wait_cycles;
    logic [SCOUNT_W-1:0]  index;
    logic                 split;
    logic                 applied;
    sym_cfg_t             sym;
    logic [SYM_WIN_W-1:0] bit_win;
    logic [SEC_WIN_W-1:0] sec_win;
    logic                 data_en;
    logic [SEC_IDX_W-1:0] data_idx0;
    logic [SEC_IDX_W-1:0] data_idx1;
    logic [EPOCH_W-1:0]   int_len;
    logic [SEC_IDX_W-1:0] sec_base;
    logic [SEC_LEN_W-1:0] sec_len;
    logic [SEC_IDX_W-1:0] sec_idx;
    logic                 four_quad;
    logic [DISC_W-1:0]    sym_p;
    logic [DISC_W-1:0]    sym_dp;
    logic [DISC_W-1:0]    sym_p0;
    logic [DISC_W-1:0]    sym_dp0;
    logic [DISC_W-1:0]    sym_dp1;
    nco_update_t          noise;
    logic [EPOCH_W-1:0]   move;
    logic                 sec_lock;
    logic [SEC_LEN_W-1:0] sec_move;
    int                   records;
    logic                 dropped;
  } request_t;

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
  rb_sym_if sym_port ();
  logic [SYNC_TOL_W-1:0] tol_signed;
  logic [SYNC_TOL_W-1:0] tol_magnitude;

  rb_sync #(
      .CHANNELS(CHANNELS)
  ) u_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .disc         (disc_link),
      .loop_update  (loop_port),
      .update       (sched_port),
      .record       (record_port),
      .sec_rd       (sec_port),
      .symbols      (sym_port),
      .tol_signed   (tol_signed),
      .tol_magnitude(tol_magnitude)
  );

  // case files
  string case_dir;
  int request_count;
  int record_count;
  int item_count;
  int update_count = 0;
  request_t requests[];
  record_bits_t expect_record[];
  logic [ItemBits-1:0] expect_item[];
  logic [CODE_WORD_W-1:0] secondary[MAX_CHANNELS*8];

  int errors = 0;
  int record_stall = 0;
  int update_stall = 0;
  int sec_stall = 0;
  int records_seen = 0;
  int items_seen = 0;
  int updates_seen = 0;
  int beat_index = 0;
  nco_update_t update_expect[$];
  longint taken_at[$];
  int records_due[$];
  longint offered_take = -1;
  bit just_reset = 1'b0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic load_case();
    int fd;
    int tol_s;
    int tol_m;
    logic [255:0] field[Fields];
    record_bits_t record_word;
    logic [ItemBits-1:0] item_word;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    void'($value$plusargs("RECORD_STALL=%d", record_stall));
    void'($value$plusargs("UPDATE_STALL=%d", update_stall));
    void'($value$plusargs("SEC_STALL=%d", sec_stall));
    fd = $fopen({case_dir, "/settings.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open settings");
    if ($fscanf(fd, "%d %d %d %d %d", tol_s, tol_m, request_count, record_count, item_count) != 5)
      $fatal(1, "bad settings");
    $fclose(fd);
    tol_signed = SYNC_TOL_W'(tol_s);
    tol_magnitude = SYNC_TOL_W'(tol_m);
    $readmemh({case_dir, "/secondary.hex"}, secondary);

    // fields are scanned into plain variables and then copied, because one simulator leaves
    // a dynamic array element wider than 64 bits unwritten when it is the target of $fscanf
    requests = new[request_count];
    fd = $fopen({case_dir, "/requests.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open requests");
    for (int index = 0; index < request_count; index++) begin
      for (int column = 0; column < Fields; column++) begin
        if ($fscanf(fd, "%h", field[column]) != 1) $fatal(1, "short requests file");
      end
      requests[index].kind = 4'(field[0]);
      requests[index].ch = CH_W'(field[1]);
      requests[index].gen = GEN_W'(field[2]);
      requests[index].wait_cycles = int'(field[3]);
      requests[index].index = SCOUNT_W'(field[4]);
      requests[index].split = field[5][0];
      requests[index].applied = field[6][0];
      // reserved bits at random, which the unit must ignore; quad belongs to the settings copy
      requests[index].sym = sym_cfg_t'($urandom());
      requests[index].sym.quad = 1'b0;
      requests[index].sym.mode = sym_mode_t'(field[7][1:0]);
      requests[index].sym.len0 = SYM_LEN_W'(field[8]);
      requests[index].sym.lobes = field[9][0];
      requests[index].sym.out = field[10][0];
      requests[index].sym.sec_search = field[11][0];
      requests[index].sym.len1 = SYM_LEN_W'(field[12]);
      requests[index].bit_win = SYM_WIN_W'(field[13]);
      requests[index].sec_win = SEC_WIN_W'(field[14]);
      requests[index].data_en = field[15][0];
      requests[index].data_idx0 = SEC_IDX_W'(field[16]);
      requests[index].data_idx1 = SEC_IDX_W'(field[17]);
      requests[index].int_len = EPOCH_W'(field[18]);
      requests[index].sec_base = SEC_IDX_W'(field[19]);
      requests[index].sec_len = SEC_LEN_W'(field[20]);
      requests[index].sec_idx = SEC_IDX_W'(field[21]);
      requests[index].four_quad = field[22][0];
      requests[index].sym_p = DISC_W'(field[23]);
      requests[index].sym_dp = DISC_W'(field[24]);
      requests[index].sym_p0 = DISC_W'(field[25]);
      requests[index].sym_dp0 = DISC_W'(field[26]);
      requests[index].sym_dp1 = DISC_W'(field[27]);
      requests[index].noise = nco_update_t'(field[28]);
      requests[index].move = EPOCH_W'(field[29]);
      requests[index].sec_lock = field[30][0];
      requests[index].sec_move = SEC_LEN_W'(field[31]);
      requests[index].records = int'(field[32]);
      requests[index].dropped = field[33][0];
      if (requests[index].kind != 4'd2 && !requests[index].dropped) update_count++;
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

    expect_item = new[item_count];
    fd = $fopen({case_dir, "/items.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open items");
    for (int index = 0; index < item_count; index++) begin
      if ($fscanf(fd, "%h", item_word) != 1) $fatal(1, "short items file");
      expect_item[index] = item_word;
    end
    $fclose(fd);
  endtask

  // the loop's side: a set is taken, then answered; a start is answered alone
  task automatic drive_request(input request_t request);
    nco_update_t value;
    value = request.noise;
    value.ch = request.ch;
    value.gen = request.gen;
    repeat (request.wait_cycles) @(posedge clk);
    if (just_reset) begin
      // the first cycle after a reset offers a start
      just_reset = 1'b0;
    end else if (request.kind == 4'd1) begin
      disc_t set;
      set = disc_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      set.ch = request.ch;
      set.gen = request.gen;
      set.chunk = request.index[SCOUNT_W-1:CHUNK_LOG2];
      set.offset = request.index[CHUNK_LOG2-1:0];
      set.split = request.split;
      set.sync_applied = request.applied;
      set.sym = request.sym;
      set.bit_win = request.bit_win;
      set.sec_win = request.sec_win;
      set.data_en = request.data_en;
      set.data_idx[0] = request.data_idx0;
      set.data_idx[1] = request.data_idx1;
      set.int_len = request.int_len;
      set.sec_base = request.sec_base;
      set.sec_len = request.sec_len;
      set.sec_idx = request.sec_idx;
      set.cfg.pll_type = request.four_quad ? PLL_FOUR_QUAD : PLL_COSTAS;
      set.sym_p = request.sym_p;
      set.sym_dp = request.sym_dp;
      set.sym_p0 = request.sym_p0;
      set.sym_dp0 = request.sym_dp0;
      set.sym_dp1 = request.sym_dp1;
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
    if (request.dropped) begin
      // a reset meets this update in the pipeline
    end else if (request.move != '0) begin
      nco_update_t moved;
      moved = value;
      moved.ctl.sync_toggle = !value.ctl.sync_toggle;
      moved.ctl.epoch_delta = request.move;
      moved.ctl.sec_delta = '0;
      update_expect.push_back(moved);
    end else if (request.sec_lock) begin
      nco_update_t moved;
      moved = value;
      moved.ctl.sync_toggle = !value.ctl.sync_toggle;
      moved.ctl.epoch_delta = '0;
      moved.ctl.sec_delta = '0;
      moved.ctl.sec_delta[CODE_LOBE0_PILOT] = request.sec_move;
      update_expect.push_back(moved);
    end else begin
      update_expect.push_back(value);
    end
    records_due.push_back(request.dropped ? 0 : request.records);
    loop_port.valid  <= 1'b1;
    loop_port.update <= value;
    do @(posedge clk); while (!loop_port.ready);
    taken_at.push_back(cycle);
    loop_port.valid  <= 1'b0;
    loop_port.update <= nco_update_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  // scheduler side: every update as expected, offered in time
  always @(posedge clk) begin
    sched_port.ready <= ($urandom_range(99) >= update_stall);
    if (rst_n && sched_port.valid && taken_at.size() != 0 && offered_take != taken_at[0]) begin
      offered_take = taken_at[0];
      if (cycle - taken_at[0] > OfferCycles) begin
        fail($sformatf("update offered %0d cycles after its take", cycle - taken_at[0]));
      end
    end
    if (rst_n && sched_port.valid && sched_port.ready) begin
      updates_seen++;
      if (update_expect.size() == 0) begin
        fail("update with none expected");
      end else begin
        nco_update_t want;
        want = update_expect.pop_front();
        if (sched_port.update !== want) begin
          fail($sformatf("update %0d: got %h expected %h", updates_seen, sched_port.update, want));
        end
      end
    end
  end

  // record sink: records in order, two cycles each once the port accepts
  typedef struct {
    longint take;
    int     records;
  } plan_t;

  plan_t record_plan[$];
  record_bits_t beats;
  plan_t current = '{take: 0, records: 0};
  int record_ordinal = 0;

  always @(posedge clk) begin
    if (rst_n && loop_port.valid && loop_port.ready && records_due.size() != 0) begin
      record_plan.push_back('{take: cycle, records: records_due.pop_front()});
    end
  end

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
        while (current.records == 0 && record_plan.size() != 0) begin
          current = record_plan.pop_front();
          record_ordinal = 0;
        end
        current.records--;
        record_ordinal++;
        if (record_stall == 0 &&
            cycle - current.take > longint'(OfferCycles - 1 + RecordCycles * record_ordinal)) begin
          fail($sformatf(
               "record %0d of an update %0d cycles after its take",
               record_ordinal,
               cycle - current.take
               ));
        end
      end
    end
  end

  // a core reset one to three cycles after the last update's take, which it drops
  task automatic core_reset();
    repeat ($urandom_range(0, 2)) @(posedge clk);
    rst_n <= 1'b0;
    repeat ($urandom_range(2, 10)) @(posedge clk);
    if (update_expect.size() != 0) fail("a reset met an update that was expected to leave");
    update_expect.delete();
    taken_at.delete();
    record_plan.delete();
    records_due.delete();
    current = '{take: 0, records: 0};
    beat_index = 0;
    rst_n <= 1'b1;
    just_reset = 1'b1;
  endtask

  // symbol link: every item as expected, in order
  always @(posedge clk) begin
    if (rst_n && sym_port.valid) begin
      if (items_seen >= item_count) begin
        fail($sformatf("unexpected link item %h", sym_port.item));
      end else if (sym_port.item !== expect_item[items_seen]) begin
        fail($sformatf(
             "link item %0d: got %h expected %h", items_seen, sym_port.item, expect_item[items_seen]
             ));
      end
      items_seen++;
    end
  end

  // secondary memory, answered two cycles after a read is taken
  logic [CODE_WORD_W-1:0] sec_word_q[2];
  logic sec_taken_q[2];

  always @(posedge clk) begin
    sec_port.ready <= rst_n && ($urandom_range(99) >= sec_stall);
    sec_taken_q[0] <= rst_n && sec_port.valid && sec_port.ready;
    sec_word_q[0]  <= secondary[8*int'(sec_port.ch)+int'(sec_port.word)];
    sec_taken_q[1] <= rst_n && sec_taken_q[0];
    sec_word_q[1]  <= sec_word_q[0];
  end

  assign sec_port.resp_valid = sec_taken_q[1];
  assign sec_port.resp_data  = sec_word_q[1];

  // nothing leaves while in reset
  always @(posedge clk) begin
    if (!rst_n && (sched_port.valid || record_port.valid || loop_port.ready || sym_port.valid)) begin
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
      if (requests[index].kind == 4'd2) core_reset();
      else drive_request(requests[index]);
    end
    while (update_expect.size() != 0 || records_seen != record_count || items_seen != item_count)
    begin
      @(posedge clk);
      if (cycle > 4000000) break;
    end
    repeat (20) @(posedge clk);
    $display("requests %0d, updates %0d of %0d, records %0d of %0d, link items %0d of %0d",
             request_count, updates_seen, update_count, records_seen, record_count, items_seen,
             item_count);
    if (errors == 0 && updates_seen == update_count && records_seen == record_count &&
        items_seen == item_count) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
