module tb_code
  import rb_pkg::*;
#(
    parameter int Lanes = 8,
    parameter int Channels = 80
);
  timeunit 1ns; timeprecision 1ps;

  localparam int Ports = Lanes + 1;
  localparam int Slots = 16;
  localparam int MaxLength = 16384;
  localparam int WatchdogCycles = 2_000_000;
  // windows use the lower channels, background host writes the upper ones
  localparam int WindowChannels = Channels * 4 / 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int windows_checked = 0;
  int windows_per_port = 40;
  int ports_done = 0;
  int arrived = 0;
  int resets = 0;
  int resets_done = 0;
  int windows_aborted = 0;
  int worst_latency[Ports];

  always #1.222 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
    end
  end

  rb_chip_if chip[Ports] ();
  rb_mem_wr_if mem_wr ();

  // the synchronization unit's read port stays idle here
  rb_sec_rd_if sec_rd ();

  assign sec_rd.valid = 1'b0;
  assign sec_rd.ch = '0;
  assign sec_rd.word = '0;

  rb_code #(
      .LANES   (Lanes),
      .CHANNELS(Channels)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .chip  (chip),
      .mem_wr(mem_wr),
      .sec_rd(sec_rd)
  );

  // reference contents
  bit code_ram[CODE_RAM_BITS];
  code_slot_t slot_table[CODE_SLOTS];
  bit secondary[Channels][SEC_BITS];
  bit chip_table[Slots][MaxLength];
  lfsr_state_t state_table[Slots][MaxLength];

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic int parity14(input logic [LFSR_W-1:0] value);
    int result = 0;
    for (int bit_index = 0; bit_index < LFSR_W; bit_index++) result ^= int'(value[bit_index]);
    return result;
  endfunction

  // straightforward chip-by-chip expansion of one slot
  function automatic void expand_slot(input int slot);
    code_slot_t s = slot_table[slot];
    int mask_a = (1 << s.lfsr_len_a) - 1;
    int mask_b = (1 << s.lfsr_len_b) - 1;
    int a = s.init_a & mask_a;
    int b = s.init_b & mask_b;
    for (int i = 0; i < s.length; i++) begin
      if (s.source == CODE_SRC_RAM) begin
        chip_table[slot][i] = code_ram[(s.ram_base+i)%CODE_RAM_BITS];
      end else begin
        if (s.short_len_a != 0 && i % s.short_len_a == 0) a = s.init_a & mask_a;
        state_table[slot][i] = '{b: LFSR_W'(b), a: LFSR_W'(a)};
        chip_table[slot][i] = 1'(parity14(LFSR_W'(a) & s.out_a) ^ parity14(LFSR_W'(b) & s.out_b));
        a = ((a << 1) | parity14(LFSR_W'(a) & s.taps_a)) & mask_a;
        b = ((b << 1) | parity14(LFSR_W'(b) & s.taps_b)) & mask_b;
      end
    end
  endfunction

  // host writes
  typedef struct {
    mem_target_t target;
    int addr;
    logic [CODE_WORD_W-1:0] data;
  } host_request_t;

  host_request_t host_queue[$];
  int host_asked = 0;
  int host_taken = 0;

  // One process drives the port and clears it before it presents the next write, because one
  // simulator commits two nonblocking writes of one step in source order, not in the order run.
  initial begin
    forever begin
      mem_wr.valid <= 1'b0;
      mem_wr.addr  <= 'x;
      mem_wr.data  <= 'x;
      wait (host_queue.size() != 0);
      mem_wr.valid  <= 1'b1;
      mem_wr.target <= host_queue[0].target;
      mem_wr.addr   <= WINDOW_ADDR_W'(host_queue[0].addr);
      mem_wr.data   <= host_queue[0].data;
      do @(posedge clk); while (!mem_wr.ready);
      void'(host_queue.pop_front());
      host_taken++;
    end
  end

  // returns once the write is taken
  task automatic host_write(input mem_target_t target, input int addr,
                            input logic [CODE_WORD_W-1:0] data);
    int ticket;
    ticket = host_asked;
    host_asked++;
    host_queue.push_back('{target, addr, data});
    wait (host_taken > ticket);
  endtask

  function automatic logic [CODE_WORD_W-1:0] random_word();
    logic [CODE_WORD_W-1:0] word;
    for (int part = 0; part < CODE_WORD_W / 32; part++) word[32*part+:32] = $urandom();
    return word;
  endfunction

  task automatic load_code_ram();
    for (int word = 0; word < CODE_RAM_BITS / CODE_WORD_W; word++) begin
      logic [CODE_WORD_W-1:0] data = random_word();
      for (int bit_index = 0; bit_index < CODE_WORD_W; bit_index++) begin
        code_ram[word*CODE_WORD_W+bit_index] = data[bit_index];
      end
      host_write(MEM_CODE_RAM, word, data);
    end
  endtask

  task automatic load_secondary();
    for (int word = 0; word < Channels * SEC_BITS / CODE_WORD_W; word++) begin
      logic [CODE_WORD_W-1:0] data = random_word();
      for (int bit_index = 0; bit_index < CODE_WORD_W; bit_index++) begin
        secondary[word/8][(word%8)*CODE_WORD_W+bit_index] = data[bit_index];
      end
      host_write(MEM_SECONDARY, word, data);
    end
  endtask

  function automatic code_slot_t ram_slot(input int base, input int length);
    code_slot_t s = '0;
    s.source   = CODE_SRC_RAM;
    s.ram_base = CODE_ADDR_W'(base);
    s.length   = CHIP_IDX_W'(length);
    return s;
  endfunction

  function automatic code_slot_t lfsr_slot(input int stages, input int taps_a, input int taps_b,
                                           input int length, input int short_len);
    code_slot_t s = '0;
    s.source = CODE_SRC_LFSR;
    s.length = CHIP_IDX_W'(length);
    s.lfsr_len_a = 4'(stages);
    s.lfsr_len_b = 4'(stages);
    s.taps_a = LFSR_W'(taps_a);
    s.taps_b = LFSR_W'(taps_b);
    s.init_a = LFSR_W'(1 + $urandom_range((1 << stages) - 2));
    s.init_b = LFSR_W'(1 + $urandom_range((1 << stages) - 2));
    s.out_a = LFSR_W'(1 << (stages - 1));
    s.out_b = LFSR_W'((1 << (stages - 1)) | 1);
    s.short_len_a = CHIP_IDX_W'(short_len);
    return s;
  endfunction

  task automatic load_slots();
    slot_table[0]  = ram_slot(0, 1023);
    slot_table[1]  = ram_slot(1023, 4092);
    slot_table[2]  = ram_slot(5115 + 77, 10230);
    slot_table[3]  = ram_slot(20000 + 131, 511);
    slot_table[4]  = ram_slot(40960, 16383);
    slot_table[5]  = ram_slot(CODE_RAM_BITS - 10230, 10230);
    slot_table[6]  = ram_slot(70000 + 255, 2046);
    slot_table[7]  = ram_slot(90001, 1023);
    slot_table[8]  = lfsr_slot(10, 'h0204, 'h02C7, 1023, 0);
    slot_table[9]  = lfsr_slot(13, 'h15FE, 'h196D, 10230, 8190);
    slot_table[10] = lfsr_slot(14, 'h26D6, 'h30DD, 16383, 0);
    slot_table[11] = lfsr_slot(10, 'h0204, 'h02C7, 600, 5);
    slot_table[12] = lfsr_slot(13, 'h15FE, 'h196D, 511, 8);
    slot_table[13] = lfsr_slot(13, 'h15FE, 'h196D, 4092, 1);
    slot_table[14] = lfsr_slot(10, 'h0204, 'h02C7, 1023, 3);
    slot_table[15] = lfsr_slot(14, 'h26D6, 'h30DD, 10230, 9);
    for (int slot = 0; slot < Slots; slot++) begin
      host_write(MEM_SLOT, slot, {{(CODE_WORD_W - $bits(code_slot_t)) {1'b1}}, slot_table[slot]});
      expand_slot(slot);
    end
  endtask

  // background host traffic on memory no window uses
  bit background = 1'b0;

  task automatic background_writes();
    while (background) begin
      int choice = $urandom_range(2);
      repeat ($urandom_range(6)) @(posedge clk);
      if (!background) break;
      case (choice)
        0: host_write(MEM_CODE_RAM, 800 + $urandom_range(1000), random_word());
        1: host_write(MEM_SLOT, 32 + $urandom_range(31), random_word());
        default:
        host_write(MEM_SECONDARY, (WindowChannels + $urandom_range(Channels - WindowChannels - 1
                   )) * 8 + $urandom_range(7), random_word());
      endcase
    end
  endtask

  // chip ports
  for (genvar port = 0; port < Ports; port++) begin : g_port
    initial begin
      chip[port].req_valid = 1'b0;
    end

    task automatic run_window(input bit aligned, input int forced_slot = -1,
                              input bit immediate = 1'b0);
      int pilot = forced_slot >= 0 ? forced_slot : $urandom_range(Slots - 1);
      int data = forced_slot >= 0 ? forced_slot : $urandom_range(Slots - 1);
      bit data_en = forced_slot >= 0 || $urandom_range(3) != 0;
      int pilot_len = slot_table[pilot].length;
      int data_len = slot_table[data].length;
      int min_len = pilot_len < data_len ? pilot_len : data_len;
      int beats = aligned ? 9 : (($urandom_range(
          9
      ) == 0) ? 9 + $urandom_range(
          7
      ) : 1 + $urandom_range(
          8
      ));
      int chips = beats * CHIP_BEAT;
      int start;
      int capture_pos;
      int capture;
      int ch = $urandom_range(WindowChannels - 1);
      int sec_base[2];
      int sec_len[2];
      int sec_idx[2];
      int received = 0;
      longint accepted;

      // starts near a code end are favoured
      case ($urandom_range(
          3
      ))
        0: start = $urandom_range(min_len - 1);
        1: start = min_len - 1 - $urandom_range(chips < min_len ? chips : min_len - 1);
        2: start = min_len - 1 - $urandom_range(40);
        default: start = $urandom_range(63);
      endcase

      capture_pos = $urandom_range(chips - 1);
      capture = (start + capture_pos) % pilot_len;
      if (data_en && slot_table[data].source == CODE_SRC_LFSR &&
          (capture >= data_len || ((capture - start + data_len) % data_len) >= chips)) begin
        capture_pos = $urandom_range((chips < min_len - start ? chips : min_len - start) - 1);
        capture = start + capture_pos;
      end

      for (int code = 0; code < 2; code++) begin
        case ($urandom_range(
            3
        ))
          0: sec_len[code] = 0;
          1: sec_len[code] = 1;
          2: sec_len[code] = 1 + $urandom_range(24);
          default: sec_len[code] = 1 + $urandom_range(SEC_BITS - 1);
        endcase
        sec_base[code] = sec_len[code] == 0 ? $urandom_range(SEC_BITS - 1) :
            $urandom_range(SEC_BITS - sec_len[code]);
        sec_idx[code] = sec_len[code] == 0 ?
            0 : ($urandom_range(1) ?
                 $urandom_range(sec_len[code] - 1) : ($urandom_range(1) ? 0 : sec_len[code] - 1));
      end

      if (!immediate) @(posedge clk);
      chip[port].req_valid <= 1'b1;
      chip[port].req_ch <= CH_W'(ch);
      chip[port].req_pilot_slot <= SLOT_W'(pilot);
      chip[port].req_data_slot <= SLOT_W'(data);
      chip[port].req_data_en <= data_en;
      chip[port].req_start <= CHIP_IDX_W'(start);
      chip[port].req_beats <= 4'(beats);
      chip[port].req_pilot_lfsr <= slot_table[pilot].source == CODE_SRC_LFSR ?
          state_table[pilot][start] : lfsr_state_t'($urandom());
      chip[port].req_data_lfsr <= slot_table[data].source == CODE_SRC_LFSR ?
          state_table[data][start] : lfsr_state_t'($urandom());
      chip[port].req_capture <= CHIP_IDX_W'(capture);
      chip[port].req_pilot_sec_base <= SEC_IDX_W'(sec_base[0]);
      chip[port].req_pilot_sec_len <= SEC_LEN_W'(sec_len[0]);
      chip[port].req_pilot_sec_idx <= SEC_IDX_W'(sec_idx[0]);
      chip[port].req_data_sec_base <= SEC_IDX_W'(sec_base[1]);
      chip[port].req_data_sec_len <= SEC_LEN_W'(sec_len[1]);
      chip[port].req_data_sec_idx <= SEC_IDX_W'(sec_idx[1]);
      do @(posedge clk); while (!chip[port].req_ready);
      accepted = cycle;
      chip[port].req_valid   <= 1'b0;
      chip[port].req_start   <= 'x;
      chip[port].req_capture <= 'x;

      while (received < beats) begin
        @(posedge clk);
        if (chip[port].beat_valid) begin
          logic [CHIP_BEAT-1:0] pilot_bits;
          logic [CHIP_BEAT-1:0] data_bits;
          for (int j = 0; j < CHIP_BEAT; j++) begin
            pilot_bits[j] = chip_table[pilot][(start+CHIP_BEAT*received+j)%pilot_len];
            data_bits[j] = data_en ? chip_table[data][(start+CHIP_BEAT*received+j)%data_len] : 1'b0;
          end
          if (chip[port].beat_pilot !== pilot_bits || chip[port].beat_data !== data_bits) begin
            fail($sformatf(
                 "port %0d beat %0d: pilot %h data %h, expected %h %h (slots %0d %0d start %0d)",
                 port,
                 received,
                 chip[port].beat_pilot,
                 chip[port].beat_data,
                 pilot_bits,
                 data_bits,
                 pilot,
                 data,
                 start
                 ));
          end
          if (chip[port].beat_last !== (received == beats - 1)) begin
            fail($sformatf("port %0d beat %0d: beat_last %b", port, received, chip[port].beat_last
                 ));
          end
          if (received == 0 && forced_slot >= 0) begin
            $display("port %0d alone, slot %0d: first beat %0d cycles after the request", port,
                     forced_slot, cycle - accepted);
          end
          if (received == 0) begin
            for (int code = 0; code < 2; code++) begin
              logic [2:0] expected = '0;
              if (sec_len[code] != 0 && (code == 0 || data_en)) begin
                int previous = sec_idx[code] == 0 ? sec_len[code] - 1 : sec_idx[code] - 1;
                int following = sec_idx[code] + 1 == sec_len[code] ? 0 : sec_idx[code] + 1;
                expected = {
                  secondary[ch][sec_base[code]+following],
                  secondary[ch][sec_base[code]+sec_idx[code]],
                  secondary[ch][sec_base[code]+previous]
                };
              end
              if ((code == 0 ? chip[port].sec_pilot : chip[port].sec_data) !== expected) begin
                fail($sformatf(
                     "port %0d: secondary chips of code %0d are %b, expected %b",
                     port,
                     code,
                     code == 0 ? chip[port].sec_pilot : chip[port].sec_data,
                     expected
                     ));
              end
            end
          end
          if (received == beats - 1) begin
            lfsr_state_t pilot_state = slot_table[pilot].source == CODE_SRC_LFSR ?
                state_table[pilot][capture] : '0;
            lfsr_state_t data_state = data_en && slot_table[data].source == CODE_SRC_LFSR ?
                state_table[data][capture] : '0;
            if (chip[port].next_pilot_lfsr !== pilot_state ||
                chip[port].next_data_lfsr !== data_state) begin
              fail($sformatf(
                   "port %0d: capture states %h %h, expected %h %h (capture %0d)",
                   port,
                   chip[port].next_pilot_lfsr,
                   chip[port].next_data_lfsr,
                   pilot_state,
                   data_state,
                   capture
                   ));
            end
            if (aligned && cycle - accepted > worst_latency[port]) begin
              worst_latency[port] = int'(cycle - accepted);
            end
          end
          received++;
        end
      end
      windows_checked++;
    endtask

    initial begin
      wait (rst_n);
      wait (background);
      repeat (5) @(posedge clk);

      // one port alone, a RAM code and two LFSR codes
      if (port == 0) begin
        run_window(1'b0, 2);
        run_window(1'b0, 8);
        run_window(1'b0, 9);
      end

      // every port starts a 9-beat window in the same cycle
      for (int round = 0; round < 4; round++) begin
        arrived++;
        wait (arrived >= (round + 1) * Ports);
        run_window(1'b1);
      end

      // random windows, abandoned by a reset in mid-traffic
      for (int window = 0; window < windows_per_port; window++) begin
        int seen;
        bit finished;
        seen = resets_done;
        finished = 1'b0;
        repeat ($urandom_range(30)) @(posedge clk);
        fork
          begin
            run_window(1'b0);
            finished = 1'b1;
          end
          wait (resets_done != seen);
        join_any
        disable fork;
        if (!finished) begin
          windows_aborted++;
          chip[port].req_valid <= 1'b0;
          wait (rst_n);
          run_window(1'b0, -1, 1'b1);
        end
      end
      ports_done++;
    end
  end

  initial begin
    if ($value$plusargs("WINDOWS=%d", windows_per_port)) begin
      $display("windows per port: %0d", windows_per_port);
    end
    void'($value$plusargs("RESETS=%d", resets));

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    load_code_ram();
    load_secondary();
    load_slots();
    background = 1'b1;
    fork
      background_writes();
    join_none

    // resets in mid-traffic, each followed by a host write in its first cycle
    wait (arrived == 4 * Ports);
    for (int reset = 0; reset < resets; reset++) begin
      repeat (200 + $urandom_range(2000)) @(posedge clk);
      if (ports_done == Ports) break;
      rst_n <= 1'b0;
      repeat (1) @(posedge clk);
      resets_done++;
      repeat (3 + $urandom_range(6)) @(posedge clk);
      rst_n <= 1'b1;
      host_write(MEM_CODE_RAM, 2000 + $urandom_range(100), random_word());
    end

    wait (ports_done == Ports);
    background = 1'b0;
    repeat (20) @(posedge clk);

    for (int port = 0; port < Ports; port++) begin
      $display("port %0d: worst 9-beat window latency %0d cycles", port, worst_latency[port]);
    end
    $display("windows checked: %0d, abandoned at a reset: %0d, resets: %0d", windows_checked,
             windows_aborted, resets_done);
    if (errors == 0 && windows_checked == Ports * (4 + windows_per_port) + 3) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d windows", errors, windows_checked);
    end
    $finish;
  end

endmodule
