`ifndef RB_TB_LANES
`define RB_TB_LANES 1
`endif
`ifndef RB_TB_L1_CHANNELS
`define RB_TB_L1_CHANNELS 4
`endif
`ifndef RB_TB_E5_CHANNELS
`define RB_TB_E5_CHANNELS 4
`endif

// verilator lint_off ZERODLY
// clock phases and the time-mark pulse start at random offsets, which may be zero
module tb_top;

  localparam int unsigned Lanes = `RB_TB_LANES;
  localparam int unsigned L1Channels = `RB_TB_L1_CHANNELS;
  localparam int unsigned E5Channels = `RB_TB_E5_CHANNELS;
  localparam int unsigned MaxRecords = 4096;
  localparam int unsigned RecordBytes = 128;

  localparam logic [19:0] RegId = 20'h00000;
  localparam logic [31:0] IdValue = 32'h5242_4753;
  localparam logic [19:0] RegRingWrIndex = 20'h0010C;
  localparam logic [19:0] RegRingRdIndex = 20'h00110;
  localparam logic [19:0] RegRingRecordCount = 20'h00120;
  localparam logic [19:0] RegRingDropCount = 20'h0011C;
  localparam logic [19:0] RegRingStatus = 20'h00118;
  localparam logic [19:0] RegIrqRaw = 20'h00088;
  localparam logic [19:0] RegIrqEnable = 20'h00084;
  localparam logic [19:0] RegE5Mode = 20'h00014;
  localparam int unsigned IrqAxiError = 5;
  localparam logic [19:0] RegStreamCountL1 = 20'h000C0;

  // clocks: 81.84 MHz and 409.2 MHz with unrelated phases
  logic fe_clk = 1'b0;
  logic core_clk = 1'b0;
  logic fe_rst_n;
  logic core_rst_n;
  realtime fe_half = 6.1095ns;
  realtime core_half = 1.2219ns;

  initial begin
    #(1ps * $urandom_range(12000));
    forever #(fe_half) fe_clk = ~fe_clk;
  end

  initial begin
    #(1ps * $urandom_range(2400));
    forever #(core_half) core_clk = ~core_clk;
  end

  // cycle counts and watchdog
  longint unsigned core_cycle;
  longint unsigned fe_cycle;
  longint unsigned max_cycles = 3_000_000;
  int errors = 0;

  always @(posedge core_clk) begin
    core_cycle <= core_cycle + 1;
    if (core_cycle > max_cycles) begin
      $display("watchdog: no end after %0d core cycles", core_cycle);
      $fatal(1, "watchdog expired");
    end
  end

  always @(posedge fe_clk) fe_cycle <= fe_cycle + 1;

  // dut ports
  logic         l1_valid;
  logic [  3:0] l1_i;
  logic [  3:0] l1_q;
  logic         e5_valid;
  logic [  3:0] e5_i;
  logic [  3:0] e5_q;
  logic         e5_sb;
  logic [  7:0] agc_l1_gain;
  logic [  7:0] agc_e5a_gain;
  logic [  7:0] agc_e5b_gain;
  logic         pps_out;
  logic         time_mark = 1'b0;
  logic         irq;

  logic [ 19:0] s_axil_awaddr;
  logic [  2:0] s_axil_awprot;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 31:0] s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [ 19:0] s_axil_araddr;
  logic [  2:0] s_axil_arprot;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready;

  logic [  3:0] m_axi_awid;
  logic [ 39:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;

  rb_top #(
      .LANES(Lanes),
      .L1_CHANNELS(L1Channels),
      .E5_CHANNELS(E5Channels)
  ) dut (
      .fe_clk(fe_clk),
      .fe_rst_n(fe_rst_n),
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .l1_valid(l1_valid),
      .l1_i(l1_i),
      .l1_q(l1_q),
      .e5_valid(e5_valid),
      .e5_i(e5_i),
      .e5_q(e5_q),
      .e5_sb(e5_sb),
      .agc_l1_gain(agc_l1_gain),
      .agc_e5a_gain(agc_e5a_gain),
      .agc_e5b_gain(agc_e5b_gain),
      .pps_out(pps_out),
      .time_mark(time_mark),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .irq(irq)
  );

  // bus-functional models
  tb_sample_bfm samples (
      .fe_clk(fe_clk),
      .l1_valid(l1_valid),
      .l1_i(l1_i),
      .l1_q(l1_q),
      .e5_valid(e5_valid),
      .e5_i(e5_i),
      .e5_q(e5_q),
      .e5_sb(e5_sb)
  );

  tb_axil_bfm host (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  tb_axi_mem memory (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready)
  );

  // symbol link driver, forced onto the link in place of synchronization
  logic link_valid;
  rb_pkg::sym_item_t link_item;

  tb_sym_driver link_driver (
      .clk  (core_clk),
      .valid(link_valid),
      .item (link_item)
  );

`ifdef RB_TB_LOAD
  tb_load_monitor #(
      .Lanes(Lanes)
  ) load_monitor (
      .clk  (core_clk),
      .rst_n(core_rst_n)
  );
`endif

  // time mark, asynchronous to both clocks
  task automatic pulse_time_mark(input int unsigned width_ns);
    #(1ps * $urandom_range(5000));
    time_mark = 1'b1;
    #(1ns * width_ns);
    time_mark = 1'b0;
  endtask

  // gain words hold their reset value unless a case runs the AGC loop
  bit agc_checked = 1'b1;

  always @(posedge fe_clk) begin
    if (fe_rst_n && agc_checked && {agc_l1_gain, agc_e5a_gain, agc_e5b_gain} !== 24'h808080)
      report($sformatf("AGC gain words %h %h %h, want 80", agc_l1_gain, agc_e5a_gain, agc_e5b_gain
             ));
    if (fe_rst_n && $isunknown(pps_out)) report("pps_out unknown");
  end

  // ports stay closed while their domain is held in reset
  int unsigned core_reset_cycles;

  always @(posedge core_clk) begin
    core_reset_cycles <= core_rst_n ? 0 : core_reset_cycles + 1;
    if (core_reset_cycles >= 4 && core_rst_n == 1'b0) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid)
        report("AXI4-Lite slave handshake output high in core reset");
      if (m_axi_awvalid || m_axi_wvalid) report("AXI4 master valid high in core reset");
    end
    if (core_rst_n && (^{s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid,
                         s_axil_rvalid, m_axi_awvalid, m_axi_wvalid, irq}) === 1'bx)
      report("unknown value on a core control output");
  end

  function automatic void report(input string message);
    errors++;
    $error("%0d: %s", core_cycle, message);
  endfunction

  // expected dump records
  logic [1023:0] expected[MaxRecords];
  logic [7:0] expected_flags[MaxRecords];
  int unsigned expected_count = 0;
  int unsigned pending[int unsigned][$];

  // host view of the dump ring
  logic [39:12] ring_base = '0;
  int unsigned ring_size_log2 = 12;
  int unsigned ring_read = 0;
  int unsigned received = 0;
  int unsigned received_since_reset = 0;
  int unsigned skipped = 0;
  int unsigned mismatches = 0;
  bit allow_drops = 1'b0;
  bit exact_drops = 1'b0;
  int unsigned first_gap = 0;

  // channels checked only for order and a prompt above a floor, in the full-load run
  int unsigned loose_floor[int unsigned];
  int unsigned loose_seq[int unsigned];

  function automatic longint unsigned magnitude(input logic [31:0] value);
    return value[31] ? 64'(-$signed(value)) : 64'(value);
  endfunction

  function automatic void check_loose(input logic [1023:0] record);
    int unsigned channel = int'(record[14:8]);
    int unsigned seq = int'(record[37:22]);
    longint unsigned prompt = 0;
    for (int beat = 3; beat <= 6; beat += 3)
    prompt += magnitude(record[128*beat+:32]) + magnitude(record[128*beat+32+:32]);
    if (loose_seq.exists(channel) && seq != loose_seq[channel])
      report($sformatf(
             "record %s out of order, want seq %0d", record_key(record[37:8]), loose_seq[channel]));
    if (prompt < 64'(loose_floor[channel]))
      report(
          $sformatf(
          "record %s prompt %0d below %0d", record_key(record[37:8]), prompt, loose_floor[channel]
          ));
    loose_seq[channel] = (seq + 1) % 65536;
  endfunction

  function automatic int unsigned record_channel(input logic [14:8] record);
    return int'(record);
  endfunction

  task automatic load_expected(input string dir);
    int handle;
    int found;
    handle = $fopen({dir, "/records.txt"}, "r");
    if (handle == 0) $fatal(1, "no %s/records.txt", dir);
    found = $fscanf(handle, "%d", expected_count);
    $fclose(handle);
    if (found != 1 || expected_count > MaxRecords) $fatal(1, "unreadable records.txt");
    if (expected_count != 0) begin
      $readmemh({dir, "/records.hex"}, expected);
      $readmemh({dir, "/record_flags.hex"}, expected_flags);
    end
    for (int unsigned index = 0; index < expected_count; index++)
      pending[record_channel(expected[index][14:8])].push_back(index);
  endtask

  function automatic string record_key(input logic [37:8] record);
    // verilator lint_off UNUSEDSIGNAL
    // the key names a record by channel, generation and sequence number only
    logic [21:15] unused = {record[21:18], record[15], 2'b00};
    // verilator lint_on UNUSEDSIGNAL
    return $sformatf("ch %0d gen %0d seq %0d", record[14:8], record[17:16], record[37:22]);
  endfunction

  task automatic check_record(input logic [1023:0] record);
    int unsigned channel;
    logic [11:0] index;
    channel = record_channel(record[14:8]);
    received++;
    received_since_reset++;
    if (loose_floor.exists(channel)) begin
      check_loose(record);
      return;
    end
    forever begin
      if (!pending.exists(channel) || pending[channel].size() == 0) begin
        report($sformatf("unexpected record %s", record_key(record[37:8])));
        return;
      end
      index = 12'(pending[channel].pop_front());
      if (expected[index][37:16] == record[37:16]) break;
      if (!allow_drops && !expected_flags[index][0])
        report($sformatf(
               "record %s missing before %s",
               record_key(
                   expected[index][37:8]
               ),
               record_key(
                   record[37:8]
               )
               ));
      if (skipped == 0) first_gap = received;
      if (allow_drops)
        $display(
            "%0d: record %s missing before %s",
            core_cycle,
            record_key(
                expected[index][37:8]
            ),
            record_key(
                record[37:8]
            )
        );
      skipped++;
    end
    if (record !== expected[index]) begin
      mismatches++;
      report($sformatf("record %s differs from the model", record_key(record[37:8])));
      for (int beat = 0; beat < 8; beat++)
      if (record[128*beat+:128] !== expected[index][128*beat+:128])
        $display(
            "  beat %0d got %h\n         want %h",
            beat,
            record[128*beat+:128],
            expected[index][128*beat+:128]
        );
    end
  endtask

  // required records among the first `limit` expected ones that have not arrived
  function automatic int unsigned mandatory_left(input int unsigned limit);
    int unsigned count = 0;
    foreach (pending[channel])
    for (int position = 0; position < pending[channel].size(); position++)
    if (pending[channel][position] < limit && !expected_flags[pending[channel][position]][0])
      count++;
    return count;
  endfunction

  // symbol ring: expected records from sym_records.hex, when the case has them
  localparam int unsigned MaxSymbols = 1024;
  localparam int unsigned SymbolBytes = 32;
  localparam logic [19:0] RegSymWrIndex = 20'h0018C;
  localparam logic [19:0] RegSymRdIndex = 20'h00190;
  localparam logic [19:0] RegSymDropCount = 20'h0019C;
  localparam logic [19:0] RegSymRecordCount = 20'h001A0;
  logic [255:0] sym_expected[MaxSymbols];
  logic [7:0] sym_expected_flags[MaxSymbols];
  int unsigned sym_expected_count = 0;
  int unsigned sym_pending[int unsigned][$];
  logic [39:12] sym_base = '0;
  int unsigned sym_size_log2 = 12;
  int unsigned sym_read = 0;
  int unsigned sym_received = 0;

  task automatic load_symbols(input string dir);
    int handle;
    int found;
    handle = $fopen({dir, "/sym_records.txt"}, "r");
    if (handle == 0) return;
    found = $fscanf(handle, "%d", sym_expected_count);
    $fclose(handle);
    if (found != 1 || sym_expected_count > MaxSymbols) $fatal(1, "unreadable sym_records.txt");
    if (sym_expected_count != 0) begin
      $readmemh({dir, "/sym_records.hex"}, sym_expected);
      $readmemh({dir, "/sym_record_flags.hex"}, sym_expected_flags);
    end
    for (int unsigned index = 0; index < sym_expected_count; index++)
      sym_pending[record_channel(sym_expected[index][14:8])].push_back(index);
  endtask

  // channels whose symbol ring records are counted and kept in order, in the full-load run
  int unsigned sym_loose_symbols[int unsigned];
  int unsigned sym_loose_events[int unsigned];
  int unsigned sym_loose_seq[int unsigned];
  int unsigned sym_count[int unsigned];
  int unsigned event_count[int unsigned];

  function automatic void check_loose_symbol(input logic [255:0] record);
    int unsigned channel = int'(record[14:8]);
    int unsigned seq = int'(record[37:22]);
    if (sym_loose_seq.exists(channel) && seq != sym_loose_seq[channel])
      report($sformatf(
             "symbol record %s out of order, want seq %0d",
             record_key(
                 record[37:8]
             ),
             sym_loose_seq[channel]
             ));
    sym_loose_seq[channel] = (seq + 1) % 65536;
  endfunction

  task automatic check_symbol(input logic [255:0] record);
    int unsigned channel;
    int unsigned index;
    channel = record_channel(record[14:8]);
    sym_received++;
    if (record[56])
      event_count[channel] = event_count.exists(channel) ? event_count[channel] + 1 : 1;
    else sym_count[channel] = sym_count.exists(channel) ? sym_count[channel] + 1 : 1;
    if (sym_loose_symbols.exists(channel)) begin
      check_loose_symbol(record);
      return;
    end
    if (!sym_pending.exists(channel) || sym_pending[channel].size() == 0) begin
      report($sformatf("unexpected symbol record %s", record_key(record[37:8])));
      return;
    end
    index = sym_pending[channel].pop_front();
    if (record !== sym_expected[index]) begin
      report($sformatf("symbol record %s differs from the model", record_key(record[37:8])));
      for (int beat = 0; beat < 2; beat++)
      if (record[128*beat+:128] !== sym_expected[index][128*beat+:128])
        $display(
            "  beat %0d got %h\n         want %h",
            beat,
            record[128*beat+:128],
            sym_expected[index][128*beat+:128]
        );
    end
  endtask

  task automatic drain_symbols();
    logic [31:0] write_index;
    logic [255:0] record;
    logic [39:4] address;
    int unsigned moved = 0;
    checked_read(RegSymWrIndex, write_index);
    while (sym_read != write_index) begin
      address = {sym_base, 8'h00} | 36'(sym_read >> 4);
      for (int beat = 0; beat < 2; beat++) record[128*beat+:128] = memory.peek(address + 36'(beat));
      check_symbol(record);
      sym_read = (sym_read + SymbolBytes) % (1 << sym_size_log2);
      moved++;
    end
    if (moved != 0) host_write_checked(RegSymRdIndex, sym_read);
  endtask

  function automatic int unsigned symbols_left(input int unsigned limit);
    int unsigned count = 0;
    foreach (sym_pending[channel])
    for (int position = 0; position < sym_pending[channel].size(); position++)
    if (sym_pending[channel][position] < limit && !sym_expected_flags[sym_pending[channel][position]][0])
      count++;
    return count;
  endfunction

  task automatic host_write_checked(input logic [19:0] address, input logic [31:0] value);
    logic [2:0] resp;
    host.write(address, value, 4'hf, resp);
    if (resp != 0) report($sformatf("write %h answered %0d", address, resp));
  endtask

  // every required symbol record arrived, none is left over, and the ring counted them all
  task automatic symbols_final();
    logic [31:0] value;
    drain_symbols();
    foreach (sym_pending[channel])
      for (int position = 0; position < sym_pending[channel].size(); position++)
        if (!sym_expected_flags[sym_pending[channel][position]][0])
          report($sformatf(
                 "symbol record %s never arrived",
                 record_key(
                     sym_expected[sym_pending[channel][position]][37:8]
                 )
                 ));
    checked_read(RegSymRecordCount, value);
    if (value != sym_received)
      report($sformatf("symbol RECORD_COUNT %0d, %0d records seen", value, sym_received));
    checked_read(RegSymDropCount, value);
    if (value != 0) report($sformatf("symbol DROP_COUNT %0d", value));
    $display("symbol scoreboard: %0d records checked", sym_received);
    if (sym_loose_symbols.size() != 0) symbol_counts();
  endtask

  // symbol and event records of each channel against the least the case expects
  task automatic symbol_counts();
    string counts = "";
    int unsigned symbols = 0;
    int unsigned events = 0;
    int unsigned channels = 0;
    foreach (sym_count[channel]) symbols += sym_count[channel];
    foreach (event_count[channel]) events += event_count[channel];
    foreach (sym_loose_symbols[channel]) begin
      int unsigned have_symbols = sym_count.exists(channel) ? sym_count[channel] : 0;
      int unsigned have_events = event_count.exists(channel) ? event_count[channel] : 0;
      if (have_symbols != 0) channels++;
      counts = {counts, $sformatf(" %0d:%0d/%0d", channel, have_symbols, have_events)};
      if (have_symbols < sym_loose_symbols[channel] || have_events < sym_loose_events[channel])
        report($sformatf(
               "channel %0d wrote %0d symbol and %0d event records, want at least %0d and %0d",
               channel,
               have_symbols,
               have_events,
               sym_loose_symbols[channel],
               sym_loose_events[channel]
               ));
    end
    $display("load: %0d symbol records and %0d event records, %0d counted channels with symbols",
             symbols, events, channels);
    $display("symbols: per counted channel, symbol/event records:%s", counts);
  endtask

  // symbol link items, checked by the probe in the synchronization unit as they leave
  task automatic load_items(input string dir);
    int handle;
    int found;
    int unsigned count;
    handle = $fopen({dir, "/sym_items.txt"}, "r");
    if (handle == 0) return;
    found = $fscanf(handle, "%d", count);
    $fclose(handle);
    if (found != 1 || count > tb_sym_pkg::MaxItems) $fatal(1, "unreadable sym_items.txt");
    if (count != 0) begin
      $readmemh({dir, "/sym_items.hex"}, tb_sym_pkg::expected);
      $readmemh({dir, "/sym_item_flags.hex"}, tb_sym_pkg::expected_flags);
    end
    for (int unsigned index = 0; index < count; index++)
      tb_sym_pkg::pending[tb_sym_pkg::expected[index].ch].push_back(index);
    tb_sym_pkg::loaded = 1'b1;
  endtask

  task automatic items_final();
    if (!tb_sym_pkg::loaded) report("no link items were loaded for this case");
    else if (tb_sym_pkg::left() != 0)
      report($sformatf("%0d required link items never left the unit", tb_sym_pkg::left()));
    $display("link scoreboard: %0d items checked, %0d mismatches", tb_sym_pkg::received,
             tb_sym_pkg::errors);
  endtask

  // A restart must reach the synchronization unit while the window search of the watched
  // channel's set `index` is queued or under way: before the engine's first read of the
  // channel's memory after that set, or less than `span` cycles after it.
  realtime window_set_time;

  task automatic await_set(input int unsigned channel, input int unsigned index,
                           input longint unsigned timeout, input int line_number);
    longint unsigned limit = core_cycle + timeout;
    tb_sym_pkg::watch_ch = int'(channel);
    tb_sym_pkg::read_time.delete();
    wait (tb_track_pkg::set_count[channel] >= index || core_cycle >= limit);
    if (tb_track_pkg::set_count[channel] < index)
      report($sformatf(
             "line %0d: channel %0d reached set %0d of %0d",
             line_number,
             channel,
             tb_track_pkg::set_count[channel],
             index
             ));
    window_set_time = tb_track_pkg::set_time[channel];
    tb_sym_pkg::clear_count = 0;
  endtask

  task automatic restart_check(input int unsigned span, input int line_number);
    realtime period = 2 * core_half;
    realtime first_read = 0;
    bit read_before = 1'b0;
    if (tb_sym_pkg::clear_count == 0) begin
      report($sformatf("line %0d: no start initialization after the window set", line_number));
      return;
    end
    foreach (tb_sym_pkg::read_time[position])
      if (!read_before && tb_sym_pkg::read_time[position] > window_set_time &&
        tb_sym_pkg::read_time[position] < tb_sym_pkg::clear_time) begin
        read_before = 1'b1;
        first_read  = tb_sym_pkg::read_time[position];
      end
    if (!read_before)
      $display(
          "%0d: restart %0d cycles after the window set, while its search was queued",
          core_cycle,
          int'((tb_sym_pkg::clear_time - window_set_time) / period)
      );
    else if ((tb_sym_pkg::clear_time - first_read) / period < real'(span))
      $display(
          "%0d: restart %0d cycles into the window search",
          core_cycle,
          int'((tb_sym_pkg::clear_time - first_read) / period)
      );
    else
      report($sformatf(
             "line %0d: the restart came %0d cycles after the search began",
             line_number,
             int'((tb_sym_pkg::clear_time - first_read) / period)
             ));
    tb_sym_pkg::watch_ch = -1;
  endtask

  // software reading the dump ring
  task automatic drain();
    logic [31:0] write_index;
    logic [2:0] resp;
    logic [1023:0] record;
    logic [39:4] address;
    int unsigned moved = 0;
    host.read(RegRingWrIndex, write_index, resp);
    if (resp != 0) begin
      report($sformatf("WR_INDEX read answered %0d", resp));
      return;
    end
    while (ring_read != write_index) begin
      address = {ring_base, 8'h00} | 36'(ring_read >> 4);
      for (int beat = 0; beat < 8; beat++) record[128*beat+:128] = memory.peek(address + 36'(beat));
      check_record(record);
      ring_read = (ring_read + RecordBytes) % (1 << ring_size_log2);
      moved++;
    end
    if (moved != 0) begin
      host.write(RegRingRdIndex, ring_read, 4'hf, resp);
      if (resp != 0) report($sformatf("RD_INDEX write answered %0d", resp));
    end
  endtask

  task automatic final_check(input int unsigned settle);
    logic [31:0] value;
    logic [2:0] resp;
    int unsigned trailing = 0;
    int unsigned optional_left = 0;
    repeat (settle) @(posedge core_clk);
    drain();
    foreach (pending[channel])
      for (int position = 0; position < pending[channel].size(); position++) begin
        if (expected_flags[pending[channel][position]][0]) optional_left++;
        else if (allow_drops) begin
          trailing++;
          $display("record %s never arrived", record_key(expected[pending[channel][position]][37:8]
                   ));
        end else
          report($sformatf(
                 "record %s never arrived", record_key(expected[pending[channel][position]][37:8])
                 ));
      end
    host.read(RegRingRecordCount, value, resp);
    if (resp != 0) report($sformatf("RECORD_COUNT read answered %0d", resp));
    if (value != received_since_reset)
      report($sformatf("RECORD_COUNT %0d, %0d records seen", value, received_since_reset));
    host.read(RegRingDropCount, value, resp);
    if (resp != 0) report($sformatf("DROP_COUNT read answered %0d", resp));
    if (!allow_drops && value != 0) report($sformatf("DROP_COUNT %0d", value));
    if (exact_drops && value != skipped + trailing)
      report($sformatf("DROP_COUNT %0d, %0d records missing", value, skipped + trailing));
    if (allow_drops && (value < skipped + trailing || value > skipped + trailing + optional_left))
      report($sformatf(
             "DROP_COUNT %0d, %0d records missing and %0d optional",
             value,
             skipped + trailing,
             optional_left
             ));
    $display("scoreboard: %0d records checked, %0d missing, %0d mismatches", received,
             skipped + trailing, mismatches);
  endtask

  // a register read that must be answered OKAY
  task automatic checked_read(input logic [19:0] address, output logic [31:0] value);
    logic [2:0] resp;
    host.read(address, value, resp);
    if (resp != 0) report($sformatf("read %h answered %0d", address, resp));
  endtask

  // a ring stopped by the error response of burst `failed`: every earlier record delivered,
  // the failed burst and every later one counted dropped
  task automatic ring_stopped(input int unsigned failed, input logic [1:0] response,
                              input longint unsigned timeout);
    logic [31:0] value;
    longint unsigned limit;
    int unsigned lost = 0;
    limit = core_cycle + timeout;
    do begin
      checked_read(RegRingStatus, value);
      if (value[0] && !value[3]) break;
      repeat (16) @(posedge core_clk);
    end while (core_cycle < limit);
    if (value[3:0] != {1'b0, response, 1'b1}) begin
      report(
          $sformatf(
          "ring STATUS %h after error on burst %0d, want stopped with %0d", value, failed, response
          ));
      return;
    end
    if (!memory.burst_address.exists(failed)) begin
      report($sformatf("burst %0d was never issued", failed));
      return;
    end
    if (memory.bursts <= failed + 1)
      report($sformatf("no burst was issued after failed burst %0d", failed));
    checked_read(RegRingWrIndex, value);
    if (value != (32'(memory.burst_address[failed]) & ((32'd1 << ring_size_log2) - 1)))
      report($sformatf("WR_INDEX %h, failed burst at %h", value, memory.burst_address[failed]));
    drain();
    checked_read(RegRingRecordCount, value);
    if (value != received_since_reset)
      report($sformatf("RECORD_COUNT %0d at the stop, %0d records seen", value, received_since_reset
             ));
    for (int unsigned index = failed; index < memory.bursts; index++)
      lost += memory.burst_beats[index] * 16 / RecordBytes;
    checked_read(RegRingDropCount, value);
    if (value < lost)
      report($sformatf(
             "DROP_COUNT %0d at the stop, %0d records in bursts %0d to %0d",
             value,
             lost,
             failed,
             memory.bursts - 1
             ));
    checked_read(RegIrqRaw, value);
    if (!value[IrqAxiError]) report("IRQ_AXI_ERROR not raised at the stop");
    $display(
        "ring stopped at burst %0d of %0d: %0d records delivered, %0d in failed and later bursts",
        failed, memory.bursts, received_since_reset, lost);
  endtask

  // acquisition records, checked in order against the model
  localparam int unsigned MaxAcqRecords = 64;
  localparam int unsigned AcqBeats = 4;
  localparam int unsigned AcqRecordBytes = 16 * AcqBeats;
  localparam logic [19:0] RegAcqRingWrIndex = 20'h001CC;
  localparam logic [19:0] RegAcqRingRdIndex = 20'h001D0;
  localparam logic [19:0] RegAcqRingRecordCount = 20'h001E0;
  localparam logic [19:0] RegAcqRingDropCount = 20'h001DC;
  localparam logic [19:0] RegAcqCycles = 20'h03044;

  logic [128*AcqBeats-1:0] acq_expected[MaxAcqRecords];
  logic [128*AcqBeats-1:0] acq_mask[MaxAcqRecords];
  int unsigned acq_expected_count = 0;
  int unsigned acq_received = 0;
  int unsigned acq_since_ring = 0;
  logic [128*AcqBeats-1:0] acq_last = '0;
  bit acq_ring_on = 1'b0;
  logic [39:12] acq_ring_base = '0;
  int unsigned acq_ring_size_log2 = 12;
  int unsigned acq_ring_read = 0;

  task automatic load_acq_expected(input string dir);
    int handle;
    int found;
    handle = $fopen({dir, "/acq_records.txt"}, "r");
    if (handle == 0) return;
    found = $fscanf(handle, "%d", acq_expected_count);
    $fclose(handle);
    if (found != 1 || acq_expected_count > MaxAcqRecords) $fatal(1, "unreadable acq_records.txt");
    if (acq_expected_count != 0) begin
      $readmemh({dir, "/acq_records.hex"}, acq_expected);
      $readmemh({dir, "/acq_masks.hex"}, acq_mask);
    end
  endtask

  task automatic drain_acq();
    logic [31:0] write_index;
    logic [2:0] resp;
    logic [128*AcqBeats-1:0] record;
    logic [39:4] address;
    int unsigned moved = 0;
    host.read(RegAcqRingWrIndex, write_index, resp);
    if (resp != 0) report($sformatf("acquisition WR_INDEX read answered %0d", resp));
    while (resp == 0 && acq_ring_read != write_index) begin
      address = {acq_ring_base, 8'h00} | 36'(acq_ring_read >> 4);
      for (int beat = 0; beat < AcqBeats; beat++)
      record[128*beat+:128] = memory.peek(address + 36'(beat));
      if (acq_received >= acq_expected_count)
        report($sformatf("unexpected acquisition record %0d", acq_received));
      else if ((record & acq_mask[acq_received]) !== acq_expected[acq_received]) begin
        report($sformatf("acquisition record %0d differs from the model", acq_received));
        for (int beat = 0; beat < AcqBeats; beat++)
        $display(
            "  beat %0d got %h\n         want %h",
            beat,
            record[128*beat+:128],
            acq_expected[acq_received][128*beat+:128]
        );
      end
      acq_last = record;
      acq_received++;
      acq_since_ring++;
      acq_ring_read = (acq_ring_read + AcqRecordBytes) % (1 << acq_ring_size_log2);
      moved++;
    end
    if (moved != 0) begin
      host.write(RegAcqRingRdIndex, acq_ring_read, 4'hf, resp);
      if (resp != 0) report($sformatf("acquisition RD_INDEX write answered %0d", resp));
    end
  endtask

  task automatic acq_final();
    logic [31:0] value;
    drain_acq();
    if (acq_received != acq_expected_count)
      report($sformatf("%0d acquisition records, want %0d", acq_received, acq_expected_count));
    checked_read(RegAcqRingRecordCount, value);
    if (value != acq_since_ring)
      report($sformatf("acquisition RECORD_COUNT %0d, %0d records seen", value, acq_since_ring));
    checked_read(RegAcqRingDropCount, value);
    if (value != 0) report($sformatf("acquisition DROP_COUNT %0d", value));
    $display("acquisition scoreboard: %0d records checked", acq_received);
  endtask

  // measurement records: each is matched to the first unmatched expected record of its
  // channel and kind, because the order of records between channels follows the lanes
  localparam int unsigned MaxMeasRecords = 256;
  localparam int unsigned MeasBeats = 4;
  localparam int unsigned MeasRecordBytes = 16 * MeasBeats;
  localparam logic [19:0] RegMeasRingWrIndex = 20'h0014C;
  localparam logic [19:0] RegMeasRingRdIndex = 20'h00150;
  localparam logic [19:0] RegMeasRingRecordCount = 20'h00160;
  localparam logic [19:0] RegMeasRingDropCount = 20'h0015C;
  localparam logic [19:0] RegMeasNextLo = 20'h02010;
  localparam logic [19:0] RegMeasNextHi = 20'h02014;

  logic [128*MeasBeats-1:0] meas_expected[MaxMeasRecords];
  logic [128*MeasBeats-1:0] meas_mask[MaxMeasRecords];
  bit meas_matched[MaxMeasRecords] = '{default: 1'b0};
  int unsigned meas_expected_count = 0;
  int unsigned meas_received = 0;
  logic [39:12] meas_ring_base = '0;
  int unsigned meas_ring_size_log2 = 12;
  int unsigned meas_ring_read = 0;

  task automatic load_meas_expected(input string dir);
    int handle;
    int found;
    handle = $fopen({dir, "/meas_records.txt"}, "r");
    if (handle == 0) return;
    found = $fscanf(handle, "%d", meas_expected_count);
    $fclose(handle);
    if (found != 1 || meas_expected_count > MaxMeasRecords)
      $fatal(1, "unreadable meas_records.txt");
    if (meas_expected_count != 0) begin
      $readmemh({dir, "/meas_records.hex"}, meas_expected);
      $readmemh({dir, "/meas_masks.hex"}, meas_mask);
    end
  endtask

  function automatic void check_meas(input logic [128*MeasBeats-1:0] record);
    for (int index = 0; index < int'(meas_expected_count); index++) begin
      if (!meas_matched[index] && meas_expected[index][14:8] == record[14:8] &&
          meas_expected[index][57:56] == record[57:56]) begin
        meas_matched[index] = 1'b1;
        if ((record & meas_mask[index]) !== meas_expected[index]) begin
          report($sformatf(
                 "measurement record %0d (%s kind %0d) differs from the model",
                 index,
                 record_key(
                     record[37:8]
                 ),
                 record[57:56]
                 ));
          for (int beat = 0; beat < MeasBeats; beat++)
          $display(
              "  beat %0d got %h\n         want %h",
              beat,
              record[128*beat+:128],
              meas_expected[index][128*beat+:128]
          );
        end
        return;
      end
    end
    report($sformatf(
           "unexpected measurement record %s kind %0d", record_key(record[37:8]), record[57:56]));
  endfunction

  task automatic drain_meas();
    logic [31:0] write_index;
    logic [2:0] resp;
    logic [128*MeasBeats-1:0] record;
    logic [39:4] address;
    int unsigned moved = 0;
    host.read(RegMeasRingWrIndex, write_index, resp);
    if (resp != 0) report($sformatf("measurement WR_INDEX read answered %0d", resp));
    while (resp == 0 && meas_ring_read != write_index) begin
      address = {meas_ring_base, 8'h00} | 36'(meas_ring_read >> 4);
      for (int beat = 0; beat < MeasBeats; beat++)
      record[128*beat+:128] = memory.peek(address + 36'(beat));
      check_meas(record);
      meas_received++;
      meas_ring_read = (meas_ring_read + MeasRecordBytes) % (1 << meas_ring_size_log2);
      moved++;
    end
    if (moved != 0) begin
      host.write(RegMeasRingRdIndex, meas_ring_read, 4'hf, resp);
      if (resp != 0) report($sformatf("measurement RD_INDEX write answered %0d", resp));
    end
  endtask

  task automatic meas_final();
    logic [31:0] value;
    drain_meas();
    for (int index = 0; index < int'(meas_expected_count); index++)
      if (!meas_matched[index])
        report($sformatf(
               "measurement record %0d (%s kind %0d) never arrived",
               index,
               record_key(
                   meas_expected[index][37:8]
               ),
               meas_expected[index][57:56]
               ));
    checked_read(RegMeasRingRecordCount, value);
    if (value != meas_received)
      report($sformatf("measurement RECORD_COUNT %0d, %0d records seen", value, meas_received));
    checked_read(RegMeasRingDropCount, value);
    if (value != 0) report($sformatf("measurement DROP_COUNT %0d", value));
    $display("measurement scoreboard: %0d records checked", meas_received);
  endtask

  // the next periodic epoch at a tick offset from a stream's origin
  task automatic meas_next(input int unsigned stream, input logic [31:0] offset);
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] instant;
    logic [ 2:0] resp;
    checked_read(20'h000C8 + 20'(16 * stream), low);
    checked_read(20'h000CC + 20'(16 * stream), high);
    instant = {high, low} + 64'(offset);
    host.write(RegMeasNextLo, instant[31:0], 4'hf, resp);
    if (resp != 0) report($sformatf("NEXT_LO write answered %0d", resp));
    host.write(RegMeasNextHi, instant[63:32], 4'hf, resp);
    if (resp != 0) report($sformatf("NEXT_HI write answered %0d", resp));
  endtask

  // poll a channel until a lane holds its chunk `chunk`, so the script lines after it land
  // while that job is in flight; passing the chunk without seeing it held fails the test
  task automatic await_busy(input int unsigned channel, input logic [31:0] chunk,
                            input longint unsigned timeout, input int line_number);
    logic [19:0] status_address;
    logic [19:0] next_address;
    logic [31:0] next;
    logic [31:0] status;
    logic [31:0] again;
    longint unsigned limit;
    status_address = 20'h10000 + 20'(256 * channel) + 20'h4C;
    next_address = 20'h10000 + 20'(256 * channel) + 20'h50;
    limit = core_cycle + timeout;
    forever begin
      checked_read(next_address, next);
      if (next == chunk + 1) begin
        checked_read(status_address, status);
        if (status[1]) begin
          checked_read(next_address, again);
          if (again == chunk + 1) begin
            $display("%0d: channel %0d busy on chunk %0d, status %h", core_cycle, channel, chunk,
                     status);
            return;
          end
        end
      end
      if (next > chunk + 1 || core_cycle >= limit) begin
        report($sformatf(
               "line %0d: channel %0d at chunk %0d, never seen busy on chunk %0d",
               line_number,
               channel,
               next,
               chunk
               ));
        return;
      end
    end
  endtask

  // Channels held by lanes at one time, seen through register reads alone. A channel whose
  // STATUS shows BUSY at two reads, with the same NEXT_CHUNK before the first and after the
  // second, was held throughout, because only a dispatch sets BUSY and it also advances
  // NEXT_CHUNK. Every first read comes before every second one, so the channels held
  // throughout were held together. A lane holds at most two jobs, so three channels held
  // together show that two lanes held jobs.
  task automatic busy_together(input int unsigned count, input logic [31:0] mask,
                               input longint unsigned timeout, input int line_number);
    int unsigned members[$];
    logic [31:0] next_first[$];
    logic [31:0] status_first[$];
    logic [31:0] status_second[$];
    logic [31:0] value;
    int unsigned held;
    int unsigned best = 0;
    int unsigned rounds = 0;
    longint unsigned limit;
    for (int channel = 0; channel < 32; channel++) if (mask[channel]) members.push_back(channel);
    limit = core_cycle + timeout;
    forever begin
      next_first.delete();
      status_first.delete();
      status_second.delete();
      foreach (members[k]) begin
        checked_read(20'h10000 + 20'(256 * members[k]) + 20'h50, value);
        next_first.push_back(value);
      end
      foreach (members[k]) begin
        checked_read(20'h10000 + 20'(256 * members[k]) + 20'h4C, value);
        status_first.push_back(value);
      end
      foreach (members[k]) begin
        checked_read(20'h10000 + 20'(256 * members[k]) + 20'h4C, value);
        status_second.push_back(value);
      end
      held = 0;
      foreach (members[k]) begin
        checked_read(20'h10000 + 20'(256 * members[k]) + 20'h50, value);
        if (value == next_first[k] && status_first[k][1] && status_second[k][1]) held++;
      end
      rounds++;
      if (held > best) best = held;
      if (held >= count) begin
        $display("%0d: %0d channels held by lanes together, after %0d rounds of reads", core_cycle,
                 held, rounds);
        return;
      end
      if (core_cycle >= limit) begin
        report($sformatf(
               "line %0d: at most %0d channels held together in %0d rounds of reads, want %0d",
               line_number,
               best,
               rounds,
               count
               ));
        return;
      end
    end
  endtask

  function automatic logic [31:0] samples_sent(input string stream);
    case (stream)
      "l1": return samples.l1_sent;
      "e5": return samples.e5_sent;
      "e5l": return samples.e5l_sent;
      default: return samples.e5u_sent;
    endcase
  endfunction

  // Code RAM words written while a stream runs up to a sample count, words `first` to
  // `first + words - 1` in turn. Each write goes to the last register of a word, which sends
  // the staged word at once, so every write reaches the code RAM.
  task automatic code_writes(input int unsigned first, input int unsigned words,
                             input string stream, input logic [31:0] last_sample,
                             input longint unsigned timeout, input int line_number);
    logic [2:0] resp;
    int unsigned count = 0;
    longint unsigned limit;
    limit = core_cycle + timeout;
    while (samples_sent(
        stream
    ) < last_sample && core_cycle < limit) begin
      host.write(20'h20000 + 20'(32 * (first + count % words) + 28), 32'(count), 4'hf, resp);
      if (resp != 0)
        report($sformatf("line %0d: code RAM write %0d answered %0d", line_number, count, resp));
      count++;
    end
    if (samples_sent(stream) < last_sample)
      report($sformatf(
             "line %0d: %s stream stopped at %0d samples", line_number, stream, samples_sent(stream)
             ));
    $display("%0d: %0d code RAM words written while the %s stream ran to sample %0d", core_cycle,
             count, stream, last_sample);
  endtask

  // Line the L1 file up with the stream numbering: with the samples held, single samples are
  // sent until the count steps by a ring word, and the file is then moved to the stream index.
  task automatic align_l1(input int unsigned limit);
    logic [31:0] initial_count;
    logic [31:0] count;
    int unsigned sent;
    samples.l1_on = 1'b0;
    repeat (600) @(posedge core_clk);
    checked_read(RegStreamCountL1, initial_count);
    count = initial_count;
    for (int step = 0; step < 40 && count == initial_count; step++) begin
      sent = samples.l1_sent;
      samples.l1_on = 1'b1;
      wait (samples.l1_sent != sent);
      samples.l1_on = 1'b0;
      repeat (600) @(posedge core_clk);
      checked_read(RegStreamCountL1, count);
    end
    if (count != initial_count + 32)
      report($sformatf(
             "L1 STREAM_COUNT went from %0d to %0d over single samples", initial_count, count));
    if (count > limit)
      report($sformatf("L1 STREAM_COUNT %0d after the restart, want %0d or less", count, limit));
    $display("L1 stream lined up at sample %0d", count);
    samples.l1_sent = count;
  endtask

  // resets of one domain, with an access and a sample in the first cycle after
  longint unsigned fe_release_cycle;
  longint unsigned core_release_tick;

  // A stream that runs after a core reset alone starts at or after the tick at which the
  // reset ended, because the front end kept its time base and the samples that arrived
  // during the reset were discarded. The testbench counts that tick in fe_clk cycles from the
  // front-end reset pin, which runs ahead of the receiver time by the reset synchronizer, so
  // eight ticks are allowed.
  task automatic origin_after_reset(input int unsigned stream, input int line_number);
    logic [31:0] low;
    logic [31:0] high;
    checked_read(20'h000C8 + 20'(16 * stream), low);
    checked_read(20'h000CC + 20'(16 * stream), high);
    if ({high, low} + 64'd8 < core_release_tick)
      report($sformatf(
             "line %0d: stream %0d origin %0d, before the core reset ended at tick %0d",
             line_number,
             stream,
             {
               high, low
             },
             core_release_tick
             ));
    else
      $display(
          "stream %0d origin at tick %0d, core reset ended at tick %0d",
          stream,
          {
            high, low
          },
          core_release_tick
      );
  endtask

  // Records expected before a core reset are struck off, so a stale record that comes out
  // afterwards fails the scoreboard.
  function automatic void strike_expected(input int unsigned limit);
    foreach (pending[channel]) begin
      while (pending[channel].size() != 0 && pending[channel][0] < limit) begin
        void'(pending[channel].pop_front());
      end
    end
  endfunction

  task automatic reset_core(input int unsigned cycles, input int unsigned limit);
    @(posedge core_clk);
    reset_core_now(cycles, limit, 1'b0);
  endtask

  // the pin falls just after the current edge
  task automatic reset_core_now(input int unsigned cycles, input int unsigned limit,
                                input bit write_first);
    logic [31:0] value;
    logic [ 2:0] resp;
    core_rst_n <= 1'b0;
    // the AXI valids are low at every edge from the first one with the pin low
    repeat (cycles) begin
      @(posedge core_clk);
      if (m_axi_awvalid || m_axi_wvalid || s_axil_bvalid || s_axil_rvalid)
        report("AXI valid high at a core clock edge with core_rst_n low");
    end
    core_rst_n <= 1'b1;
    core_release_tick = fe_cycle - fe_release_cycle;
    ring_read = 0;
    received_since_reset = 0;
    strike_expected(limit);
    if (write_first) begin
      host.write(RegE5Mode, 32'd1, 4'hf, resp);
      if (resp != 0)
        report($sformatf("first access after core reset: E5_MODE write response %0d", resp));
    end
    host.read(RegId, value, resp);
    if (resp != 0 || value != IdValue)
      report($sformatf("first access after core reset: ID %h response %0d", value, resp));
  endtask

  // A core reset that meets a DMA burst held by the memory and an AXI4-Lite response held by
  // the host, so both valids are high at the last edge before the pin falls.
  task automatic reset_core_held(input bit write, input int unsigned cycles,
                                 input int unsigned limit, input int line_number);
    bit taken;
    longint unsigned deadline;
    memory.aw_stall = 100;
    memory.w_stall  = 100;
    if (write) host.write_held(RegIrqEnable, 32'h0000_0FFF, taken);
    else host.read_held(RegId, taken);
    if (!taken) report($sformatf("line %0d: held access not taken", line_number));
    deadline = core_cycle + 64'd400_000;
    do
      @(posedge core_clk);
    while (!(m_axi_awvalid && (write ? s_axil_bvalid : s_axil_rvalid)) && core_cycle < deadline);
    if (!(m_axi_awvalid && (write ? s_axil_bvalid : s_axil_rvalid))) begin
      report($sformatf(
             "line %0d: no DMA burst and held %s response to reset on",
             line_number,
             write ? "write" : "read"
             ));
      return;
    end
    $display("%0d: core reset with AWVALID %b WVALID %b BVALID %b RVALID %b", core_cycle,
             m_axi_awvalid, m_axi_wvalid, s_axil_bvalid, s_axil_rvalid);
    reset_core_now(cycles, limit, 1'b1);
    memory.aw_stall = 0;
    memory.w_stall  = 0;
  endtask

  // A core reset while the memory holds a W beat of a burst whose address it has taken. With
  // `mid_burst` set the first beat of a burst goes through before WREADY falls, so the reset cuts
  // the burst.
  int unsigned restart_burst = 0;

  function automatic bit beat_held(input bit mid_burst);
    return m_axi_wvalid && !m_axi_wready &&
        (mid_burst ? memory.current_open : memory.address_queue.size() != 0);
  endfunction

  task automatic reset_core_beat(input bit mid_burst, input int unsigned cycles,
                                 input int unsigned limit, input int line_number);
    longint unsigned deadline;
    bit burst_ended;
    deadline = core_cycle + 64'd2_000_000;
    memory.aw_stall = 0;
    memory.w_stall = mid_burst ? 0 : 100;

    // wait for the end of a burst, then take the first beat of the next
    if (mid_burst) begin
      burst_ended = 1'b0;
      do begin
        @(posedge core_clk);
        if (m_axi_wvalid && m_axi_wready) begin
          if (burst_ended) break;
          burst_ended = m_axi_wlast;
        end
      end while (core_cycle < deadline);
      memory.w_stall = 100;
    end

    do @(posedge core_clk); while (!beat_held(mid_burst) && core_cycle < deadline);
    if (!beat_held(mid_burst)) begin
      report($sformatf("line %0d: no W beat held to reset on", line_number));
      return;
    end
    $display("%0d: core reset with a W beat of burst %0d held, %0d of its beats taken, WLAST %b",
             core_cycle, memory.bursts - 1, memory.current_open ? memory.current_beats : 0,
             m_axi_wlast);
    reset_core_now(cycles, limit, 1'b0);
    memory.w_stall = 0;
    restart_burst  = memory.bursts;
  endtask

  // the first burst after the last core reset starts the ring at its base
  task automatic ring_restart(input int line_number);
    if (memory.bursts <= restart_burst)
      report($sformatf("line %0d: no burst after the core reset", line_number));
    else if (memory.burst_address[restart_burst] != {ring_base, 12'h000})
      report($sformatf(
             "line %0d: first burst after the core reset at %h, ring base %h",
             line_number,
             memory.burst_address[restart_burst],
             {
               ring_base, 12'h000
             }
             ));
  endtask

  // once the block is idle, every beat the memory took belongs to a burst it answered
  task automatic dma_idle(input int line_number);
    if (memory.current_open || memory.data_queue.size() != 0 ||
        memory.address_queue.size() != 0 || memory.response_queue.size() != 0 || m_axi_awvalid ||
        m_axi_wvalid)
      report($sformatf(
             "line %0d: DMA not idle, burst open %b, %0d beats and %0d addresses unmatched",
             line_number,
             memory.current_open,
             memory.data_queue.size(),
             memory.address_queue.size()
             ));
  endtask

  task automatic reset_fe(input int unsigned cycles, input bit held);
    logic [31:0] value;
    logic [2:0] resp;
    longint unsigned deadline;
    if (held) begin
      memory.aw_stall = 100;
      memory.w_stall = 100;
      deadline = core_cycle + 64'd400_000;
      do @(posedge core_clk); while (!m_axi_awvalid && core_cycle < deadline);
      if (!m_axi_awvalid) report("no DMA burst to hold across the front-end reset");
    end
    // assert on the edge that presents an L1 sample, so the reset meets a sample in flight
    @(negedge fe_clk);
    if (!samples.l1_phase) @(negedge fe_clk);
    @(posedge fe_clk);
    fe_rst_n <= 1'b0;
    // the core side takes accesses while the front end is in reset
    if (held) begin
      @(posedge core_clk);
      host.read(RegId, value, resp);
      if (resp != 0 || value != IdValue || fe_rst_n)
        report($sformatf(
               "read during front-end reset: ID %h response %0d, reset %b", value, resp, fe_rst_n));
    end
    repeat (cycles) @(posedge fe_clk);
    // release on the edge that presents an L1 sample, so the first cycle out of reset has one
    @(negedge fe_clk);
    if (!samples.l1_phase) @(negedge fe_clk);
    @(posedge fe_clk);
    fe_rst_n <= 1'b1;
    fe_release_cycle = fe_cycle;
    if (held && !m_axi_awvalid) report("DMA burst dropped during the front-end reset");
    @(posedge core_clk);
    host.read(RegId, value, resp);
    if (resp != 0 || value != IdValue)
      report($sformatf("first access after front-end reset: ID %h response %0d", value, resp));
    memory.aw_stall = 0;
    memory.w_stall  = 0;
  endtask

  // An aiding write whose register request reaches the loop in the cycle in which the loop
  // takes set `index` of the channel. A write to the spare address first measures the request
  // delay, and the channel's previous dump gives the delay from a dump to its set.
  task automatic aid_collide(input int unsigned channel, input logic [19:0] address,
                             input logic [31:0] data, input int unsigned index,
                             input logic [19:0] spare, input int line_number);
    logic [2:0] resp;
    realtime start;
    realtime period;
    int unsigned skew;
    int request_delay;
    int set_delay;
    longint unsigned limit;
    period = 2 * core_half;
    skew = host.max_skew;
    host.max_skew = 0;
    limit = core_cycle + 64'd4_000_000;
    wait (tb_track_pkg::set_count[channel] >= index || core_cycle >= limit);
    set_delay = int'((tb_track_pkg::set_time[channel] - tb_track_pkg::dump_time[channel]) / period);
    @(posedge core_clk);
    start = $realtime;
    host.write(spare, data, 4'hf, resp);
    request_delay = int'((tb_track_pkg::req_time - start) / period);
    tb_track_pkg::watch_ch = channel;
    tb_track_pkg::watch_index = index;
    tb_track_pkg::watch_addr = 16'h8000 + 16'(16 * channel) + 16'((address & 20'hFF) - 20'hC0) / 4;
    tb_track_pkg::hit = 1'b0;
    tb_track_pkg::watch = 1'b1;
    wait (tb_track_pkg::dump_count[channel] >= index + 1 || core_cycle >= limit);
    repeat (set_delay - request_delay) @(posedge core_clk);
    host.write(address, data, 4'hf, resp);
    if (resp != 0) report($sformatf("line %0d: aiding write answered %0d", line_number, resp));
    wait (tb_track_pkg::set_count[channel] > index || core_cycle >= limit);
    tb_track_pkg::watch = 1'b0;
    host.max_skew = skew;
    if (!tb_track_pkg::hit)
      report($sformatf(
             "line %0d: write of %h not requested as set %0d of channel %0d was taken at %0t",
             line_number,
             address,
             index,
             channel,
             tb_track_pkg::watch_set_time
             ));
    else
      $display(
          "%0d: write of %h requested in the cycle of set %0d of channel %0d",
          core_cycle,
          address,
          index,
          channel
      );
  endtask

  // level sums of the ring words that the acquisition snapshot read
  task automatic snapshot_sums(input longint sum_i, input longint sum_q, input int unsigned words,
                               input int line_number);
    if (tb_snap_pkg::words != words || tb_snap_pkg::sum_i != sum_i || tb_snap_pkg::sum_q != sum_q)
      report($sformatf(
             "line %0d: snapshot read %0d words with level sums %0d %0d, want %0d words, %0d %0d",
             line_number,
             tb_snap_pkg::words,
             tb_snap_pkg::sum_i,
             tb_snap_pkg::sum_q,
             words,
             sum_i,
             sum_q
             ));
    $display("ring mean over %0d snapshot samples: I %0.4f, Q %0.4f levels", 32 * words,
             real'(tb_snap_pkg::sum_i) / real'(32 * words),
             real'(tb_snap_pkg::sum_q) / real'(32 * words));
  endtask


  // decoder ring: expected records from dec_records.hex
  localparam int unsigned MaxDecRecords = 4096;
  localparam logic [19:0] RegDecWrIndex = 20'h0020C;
  localparam logic [19:0] RegDecRdIndex = 20'h00210;
  localparam logic [19:0] RegDecDropCount = 20'h0021C;
  localparam logic [19:0] RegDecRecordCount = 20'h00220;
  localparam logic [19:0] RegDecFrames = 20'h06008;
  localparam logic [3:0] DecRingId = 4'd4;
  logic [1023:0] dec_expected[MaxDecRecords];
  int unsigned dec_expected_count = 0;
  int unsigned dec_pending[int unsigned][$];
  logic [39:12] dec_base = '0;
  int unsigned dec_size_log2 = 12;
  int unsigned dec_read = 0;
  int unsigned dec_received = 0;
  int unsigned dec_mismatches = 0;
  int unsigned dec_jobs = 0;
  longint unsigned dec_last_written = 0;
  longint unsigned dec_previous_written = 0;

  // write cycle of each expected record and its distance from the record before it on the ring
  longint unsigned dec_record_written[int unsigned];
  longint unsigned dec_record_gap[int unsigned];

  // cycle of the write response that made each beat of the decoder ring visible
  longint unsigned dec_written[logic [35:0]];
  logic [39:4] dec_burst_address[$];
  int unsigned dec_burst_beats[$];

  always @(posedge core_clk) begin
    if (m_axi_awvalid && m_axi_awready && m_axi_awid == DecRingId) begin
      dec_burst_address.push_back(m_axi_awaddr[39:4]);
      dec_burst_beats.push_back(int'(m_axi_awlen) + 1);
    end
    if (m_axi_bvalid && m_axi_bready && m_axi_bid == DecRingId && dec_burst_address.size() != 0)
    begin
      for (int beat = 0; beat < dec_burst_beats[0]; beat++)
      dec_written[dec_burst_address[0]+36'(beat)] = core_cycle;
      void'(dec_burst_address.pop_front());
      void'(dec_burst_beats.pop_front());
    end
  end

  task automatic load_dec_expected(input string dir);
    int handle;
    int found;
    handle = $fopen({dir, "/dec_records.txt"}, "r");
    if (handle == 0) return;
    found = $fscanf(handle, "%d", dec_expected_count);
    $fclose(handle);
    if (found != 1 || dec_expected_count > MaxDecRecords) $fatal(1, "unreadable dec_records.txt");
    if (dec_expected_count != 0) begin
      $readmemh({dir, "/dec_records.hex"}, dec_expected);
    end
    for (int unsigned index = 0; index < dec_expected_count; index++)
      dec_pending[record_channel(dec_expected[index][14:8])].push_back(index);
  endtask

  function automatic int unsigned dec_beats(input logic [1023:0] record);
    return int'(record[21:18]);
  endfunction

  // a record that fails its check is named after any expected one equal to it but for channel,
  // lobe and sequence number, to tell a wrong header from wrong contents
  function automatic void dec_near(input logic [1023:0] record);
    logic [1023:0] masked = record;
    logic [1023:0] want;
    masked[56] = 1'b0;
    masked[37:22] = '0;
    masked[14:8] = '0;
    for (int unsigned index = 0; index < dec_expected_count; index++) begin
      want = dec_expected[index];
      want[56] = 1'b0;
      want[37:22] = '0;
      want[14:8] = '0;
      if (want === masked)
        $display(
            "  equal but for channel, lobe and seq to %s", record_key(dec_expected[index][37:8])
        );
    end
  endfunction

  task automatic check_dec(input logic [1023:0] record, input longint unsigned written);
    int unsigned channel;
    int unsigned index;
    logic [1023:0] want;
    channel = record_channel(record[14:8]);
    dec_received++;
    if (record[57]) dec_jobs++;
    if (!dec_pending.exists(channel) || dec_pending[channel].size() == 0) begin
      report($sformatf("unexpected decoder record %s", record_key(record[37:8])));
      for (int beat = 0; beat < dec_beats(record); beat++)
      $display("  beat %0d got %h", beat, record[128*beat+:128]);
      dec_near(record);
      return;
    end
    index = dec_pending[channel].pop_front();
    want = dec_expected[index];
    dec_record_written[index] = written;
    dec_record_gap[index] = dec_previous_written == 0 ? 0 : written - dec_previous_written;
    dec_previous_written = written;
    if (record !== want) begin
      dec_mismatches++;
      report($sformatf("decoder record %s differs from the model", record_key(record[37:8])));
      dec_near(record);
      for (int beat = 0; beat < 8; beat++)
      if (record[128*beat+:128] !== want[128*beat+:128])
        $display(
            "  beat %0d got %h\n         want %h", beat, record[128*beat+:128], want[128*beat+:128]
        );
    end
  endtask

  // records are read beat by beat as the header's length gives them; beats past it stay zero
  task automatic drain_dec();
    logic [31:0] write_index;
    logic [1023:0] record;
    logic [39:4] address;
    int unsigned beats;
    int unsigned moved = 0;
    longint unsigned written;
    checked_read(RegDecWrIndex, write_index);
    while (dec_read != write_index) begin
      record = '0;
      address = {dec_base, 8'h00} | 36'(dec_read >> 4);
      record[127:0] = memory.peek(address);
      beats = dec_beats(record);
      if (beats < 2 || beats > 8) begin
        report($sformatf("decoder record at ring offset %h has %0d beats", dec_read, beats));
        beats = 8;
      end
      for (int beat = 1; beat < beats; beat++) begin
        address = {dec_base, 8'h00} | 36'(((dec_read + 16 * beat) % (1 << dec_size_log2)) >> 4);
        record[128*beat+:128] = memory.peek(address);
      end
      written = dec_written.exists(address) ? dec_written[address] : core_cycle;
      if (written > dec_last_written) dec_last_written = written;
      check_dec(record, written);
      dec_read = (dec_read + 16 * beats) % (1 << dec_size_log2);
      moved++;
    end
    if (moved != 0) host_write_checked(RegDecRdIndex, dec_read);
  endtask

  function automatic int unsigned dec_left(input int unsigned limit);
    int unsigned count = 0;
    foreach (dec_pending[channel])
    for (int position = 0; position < dec_pending[channel].size(); position++)
    if (dec_pending[channel][position] < limit) count++;
    return count;
  endfunction

  // every record arrived and the ring counted them all
  task automatic dec_final();
    logic [31:0] value;
    drain_dec();
    foreach (dec_pending[channel])
      for (int position = 0; position < dec_pending[channel].size(); position++)
        report($sformatf(
               "decoder record %s never arrived",
               record_key(
                   dec_expected[dec_pending[channel][position]][37:8]
               )
               ));
    checked_read(RegDecRecordCount, value);
    if (value != dec_received)
      report($sformatf("decoder RECORD_COUNT %0d, %0d records seen", value, dec_received));
    checked_read(RegDecDropCount, value);
    if (value != 0) report($sformatf("decoder ring DROP_COUNT %0d", value));
    checked_read(RegDecFrames, value);
    if (value != dec_jobs)
      report($sformatf("DEC_FRAMES %0d, %0d records flagged as a frame's last part", value, dec_jobs
             ));
    $display("decoder scoreboard: %0d records checked, %0d mismatches", dec_received,
             dec_mismatches);
  endtask

  // latency of a burst whose frames all end at once, from the link item of the first frame's
  // last symbol to the write response of the last record of the ring
  task automatic dec_latency_check(input longint unsigned limit, input int unsigned item,
                                   input int line_number);
    longint unsigned worst;
    if (dec_last_written == 0 || link_driver.sent_cycle[item] == 0) begin
      report($sformatf(
             "line %0d: no decoder record or link item %0d for the latency", line_number, item));
      return;
    end
    worst = dec_last_written - link_driver.sent_cycle[item];
    $display(
        "decoder latency: %0d records, the last %0d core cycles (%0.3f ms) after link item %0d",
        dec_received, worst, real'(worst) / 409.2e3, item);
    if (worst > limit)
      report($sformatf("line %0d: decoder latency %0d cycles, limit %0d", line_number, worst, limit
             ));
  endtask

  // every record against the link item of its frame's last symbol, numbered per record in
  // dec_record_items.hex; the gap to the record before shows an engine's time on its codeword
  // when the queue is full
  task automatic dec_frame_latency(input longint unsigned limit, input string dir,
                                   input int line_number);
    logic [31:0] items[MaxDecRecords];
    logic [1023:0] record;
    longint unsigned latency;
    longint unsigned worst = 0;
    bit written;
    bit sent;
    items = '{default: '1};
    $readmemh({dir, "/dec_record_items.hex"}, items);
    for (int unsigned index = 0; index < dec_expected_count; index++) begin
      record  = dec_expected[index];
      written = dec_record_written.exists(index);
      sent    = items[index] < link_driver.count && link_driver.sent_cycle[items[index]] != 0;
      if (!written || !sent) begin
        report($sformatf(
               "line %0d: no write or link item for decoder record %0d", line_number, index));
        continue;
      end
      latency = dec_record_written[index] - link_driver.sent_cycle[items[index]];
      $display("decoder record %s frame %0d part %0d kind %0d, %0d iterations: %0d cycles %s",
               record_key(record[37:8]), record[127:112], record[109:106], record[111:110],
               record[165:161], latency,
               $sformatf("(%0.3f ms) after link item %0d, %0d after the record before",
                         real'(latency) / 409.2e3, items[index], dec_record_gap[index]));
      if (latency > worst) worst = latency;
      if (latency > limit) begin
        report($sformatf(
               "line %0d: decoder record %0d %0d cycles late", line_number, index, latency - limit
               ));
      end
    end
    $display("decoder frame latency: worst %0d core cycles (%0.3f ms) over %0d records", worst,
             real'(worst) / 409.2e3, dec_expected_count);
  endtask

  // script marks, and records that must reach memory after one
  longint unsigned dec_marks[int unsigned];

  task automatic dec_after_check(input int unsigned index, input int unsigned mark,
                                 input int line_number);
    drain_dec();
    if (!dec_marks.exists(mark) || !dec_record_written.exists(index)) begin
      report($sformatf(
             "line %0d: no mark %0d or no write of decoder record %0d", line_number, mark, index));
      return;
    end
    if (dec_record_written[index] <= dec_marks[mark])
      report($sformatf(
             "line %0d: decoder record %0d written %0d cycles before or at mark %0d",
             line_number,
             index,
             dec_marks[mark] - dec_record_written[index],
             mark
             ));
    else
      $display(
          "decoder record %0d written %0d cycles after mark %0d",
          index,
          dec_record_written[index] - dec_marks[mark],
          mark
      );
  endtask

  // host script
  task automatic run_script(input string dir);
    int handle;
    string line;
    string command;
    string word;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] d;
    logic [31:0] value;
    logic [2:0] resp;
    int fields;
    int line_number = 0;
    longint unsigned limit;

    handle = $fopen({dir, "/script.txt"}, "r");
    if (handle == 0) $fatal(1, "no %s/script.txt", dir);
    while ($fgets(
        line, handle
    ) != 0) begin
      line_number++;
      fields = $sscanf(line, "%s", command);
      if (fields != 1 || command.substr(0, 0) == "#") continue;
      a = 0;
      b = 0;
      c = 0;
      d = 0;
      word = "";
      case (command)
        "wr": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          host.write(20'(a), b, 4'hf, resp);
          if (resp != 3'(c))
            report($sformatf("line %0d: write %h answered %0d, want %0d", line_number, a, resp, c));
        end
        "wrs": begin
          fields = $sscanf(line, "%s %h %h %h %h", command, a, b, d, c);
          host.write(20'(a), b, 4'(d), resp);
          if (resp != 3'(c))
            report($sformatf("line %0d: write %h answered %0d, want %0d", line_number, a, resp, c));
        end
        "rd": begin
          fields = $sscanf(line, "%s %h %h %h %h", command, a, b, c, d);
          host.read(20'(a), value, resp);
          if (resp != 3'(d) || (value & c) != (b & c))
            report($sformatf(
                   "line %0d: read %h gave %h response %0d, want %h mask %h response %0d",
                   line_number,
                   a,
                   value,
                   resp,
                   b,
                   c,
                   d
                   ));
        end
        "poll": begin
          fields = $sscanf(line, "%s %h %h %h %h", command, a, b, c, d);
          limit  = core_cycle + 64'(d);
          do begin
            host.read(20'(a), value, resp);
            if ((value & c) == (b & c) && resp == 0) break;
            repeat (16) @(posedge core_clk);
          end while (core_cycle < limit);
          if ((value & c) != (b & c) || resp != 0)
            report($sformatf(
                   "line %0d: poll %h ended at %h, want %h mask %h", line_number, a, value, b, c));
        end
        "wait": begin
          fields = $sscanf(line, "%s %h", command, a);
          repeat (a) @(posedge core_clk);
        end
        "samples": begin
          fields = $sscanf(line, "%s %s %h", command, word, a);
          case (word)
            "l1": samples.l1_on = a[0];
            "e5": begin
              samples.e5_on = a[0];
              samples.e5_sideband = 1'b0;
            end
            "sb": begin
              samples.e5_on = a[0];
              samples.e5_sideband = 1'b1;
            end
            default: report($sformatf("line %0d: no stream %s", line_number, word));
          endcase
        end
        "seek": begin
          fields = $sscanf(line, "%s %s %h", command, word, a);
          case (word)
            "l1": samples.l1_sent = a;
            "e5": samples.e5_sent = a;
            "e5l": samples.e5l_sent = a;
            default: samples.e5u_sent = a;
          endcase
        end
        "wait_samples": begin
          fields = $sscanf(line, "%s %s %h %h", command, word, a, b);
          limit  = core_cycle + 64'(b);
          forever begin
            case (word)
              "l1": value = samples.l1_sent;
              "e5": value = samples.e5_sent;
              "e5l": value = samples.e5l_sent;
              default: value = samples.e5u_sent;
            endcase
            if (value >= a || core_cycle >= limit) break;
            @(posedge fe_clk);
          end
          if (value < a)
            report($sformatf("line %0d: %s stream stopped at %0d samples", line_number, word, value
                   ));
        end
        "ring": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          ring_base = {b[7:0], a[31:12]};
          ring_size_log2 = c < 12 ? 12 : int'(c);
          ring_read = 0;
        end
        "dumps": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          limit  = core_cycle + 64'(b);
          while (received < a && core_cycle < limit) begin
            drain();
            if (received < a) repeat (2000) @(posedge core_clk);
          end
          if (received < a)
            report(
                $sformatf(
                "line %0d: %0d dump records after %0d cycles, want %0d", line_number, received, b, a
                ));
        end
        "records": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          limit  = core_cycle + 64'(a);
          while (mandatory_left(
              b
          ) != 0 && core_cycle < limit) begin
            drain();
            if (mandatory_left(b) != 0) repeat (2000) @(posedge core_clk);
          end
          if (mandatory_left(b) != 0)
            report($sformatf(
                   "line %0d: %0d required dump records missing after %0d cycles",
                   line_number,
                   mandatory_left(
                       b
                   ),
                   a
                   ));
        end
        "drain": drain();
        "symring": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          sym_base = {b[7:0], a[31:12]};
          sym_size_log2 = c < 12 ? 12 : int'(c);
          sym_read = 0;
        end
        "symbols": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          limit  = core_cycle + 64'(a);
          while (symbols_left(
              b
          ) != 0 && core_cycle < limit) begin
            drain_symbols();
            if (symbols_left(b) != 0) repeat (2000) @(posedge core_clk);
          end
          if (symbols_left(b) != 0)
            report($sformatf(
                   "line %0d: %0d required symbol records missing after %0d cycles",
                   line_number,
                   symbols_left(
                       b
                   ),
                   a
                   ));
        end
        "symbols_final": symbols_final();
        "items_final": items_final();
        "await_set": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          await_set(a, b, 64'(c), line_number);
        end
        "restart_check": begin
          fields = $sscanf(line, "%s %h", command, a);
          restart_check(a, line_number);
        end
        "acq_ring": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          acq_ring_base = {b[7:0], a[31:12]};
          acq_ring_size_log2 = c < 12 ? 12 : int'(c);
          acq_ring_read = 0;
          acq_since_ring = 0;
          acq_ring_on = 1'b1;
        end
        "acq_records": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          limit  = core_cycle + 64'(b);
          while (acq_received < a && core_cycle < limit) begin
            drain_acq();
            if (acq_received < a) repeat (2000) @(posedge core_clk);
          end
          if (acq_received < a)
            report($sformatf(
                   "line %0d: %0d acquisition records after %0d cycles, want %0d",
                   line_number,
                   acq_received,
                   b,
                   a
                   ));
        end
        "acq_final": acq_final();
        "meas_ring": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          meas_ring_base = {b[7:0], a[31:12]};
          meas_ring_size_log2 = c < 12 ? 12 : int'(c);
          meas_ring_read = 0;
        end
        "meas_records": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          limit  = core_cycle + 64'(b);
          while (meas_received < a && core_cycle < limit) begin
            drain_meas();
            if (meas_received < a) repeat (2000) @(posedge core_clk);
          end
          if (meas_received < a)
            report($sformatf(
                   "line %0d: %0d measurement records after %0d cycles, want %0d",
                   line_number,
                   meas_received,
                   b,
                   a
                   ));
        end
        "meas_next": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          meas_next(a, b);
        end
        "meas_final": meas_final();
        "acq_cycles": begin
          fields = $sscanf(line, "%s %h", command, a);
          checked_read(RegAcqCycles, value);
          if (value != acq_last[255:224] || value < a)
            report($sformatf(
                   "line %0d: CYCLES %0d, record %0d, want at least %0d",
                   line_number,
                   value,
                   acq_last[255:224],
                   a
                   ));
          else $display("%0d: search took %0d core cycles", core_cycle, value);
        end
        "limit": begin
          fields = $sscanf(line, "%s %s %h", command, word, a);
          case (word)
            "l1": samples.l1_count = a;
            "e5": samples.e5_count = a;
            "e5l": samples.e5l_count = a;
            default: samples.e5u_count = a;
          endcase
        end
        "allow_drops": begin
          fields = $sscanf(line, "%s %h", command, a);
          allow_drops = a[0];
        end
        "axi_err": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          memory.inject[a] = 2'(b);
        end
        "stall": begin
          fields = $sscanf(line, "%s %h %h %h %h", command, a, b, c, d);
          memory.aw_stall = a;
          memory.w_stall = b;
          memory.b_stall = c;
          memory.max_b_delay = d;
        end
        "ring_stopped": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          ring_stopped(a, 2'(b), 64'(c));
        end
        "exact_drops": begin
          fields = $sscanf(line, "%s %h", command, a);
          exact_drops = a[0];
        end
        "first_gap": begin
          fields = $sscanf(line, "%s %h", command, a);
          if (skipped == 0 || first_gap < a)
            report($sformatf(
                   "line %0d: first gap after %0d records, %0d skipped, want %0d or more",
                   line_number,
                   first_gap,
                   skipped,
                   a
                   ));
        end
        "show": begin
          fields = $sscanf(line, "%s %h", command, a);
          host.read(20'(a), value, resp);
          $display("%0d: register %h reads %h, response %0d", core_cycle, a, value, resp);
        end
        "rd_min": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          host.read(20'(a), value, resp);
          if (resp != 0 || value < b)
            report($sformatf(
                   "line %0d: read %h gave %0d response %0d, want %0d or more",
                   line_number,
                   a,
                   value,
                   resp,
                   b
                   ));
        end
        "busy": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          await_busy(int'(a), b, 64'(c), line_number);
        end
        "code_writes": begin
          fields = $sscanf(line, "%s %h %h %s %h %h", command, a, b, word, c, d);
          code_writes(a, b, word, c, 64'(d), line_number);
        end
        "busy_together": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          busy_together(a, b, 64'(c), line_number);
        end
        "align": begin
          fields = $sscanf(line, "%s %h", command, a);
          align_l1(a);
        end
        "reset_core": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          reset_core(a, b);
        end
        "reset_fe": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          reset_fe(a, b[0]);
        end
        "origin_after_reset": begin
          fields = $sscanf(line, "%s %h", command, a);
          origin_after_reset(a, line_number);
        end
        "reset_core_held": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          reset_core_held(a[0], b, c, line_number);
        end
        "reset_core_beat": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          reset_core_beat(a[0], b, c, line_number);
        end
        "ring_restart": ring_restart(line_number);
        "dma_idle": dma_idle(line_number);
        "irq": begin
          fields = $sscanf(line, "%s %h", command, a);
          @(posedge core_clk);
          if (irq !== a[0]) report($sformatf("line %0d: irq %b, want %0d", line_number, irq, a[0]));
        end
        "time_mark": pulse_time_mark(50);
        "aid_collide": begin
          fields = $sscanf(line, "%s %h %h %h %h %h", command, a, b, c, d, value);
          aid_collide(int'(a), 20'(b), c, int'(d), 20'(value), line_number);
        end
        "snap_sums": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          snapshot_sums(longint'($signed(a)), longint'($signed(b)), c, line_number);
        end
        "agc_free": agc_checked = 1'b0;
        "agc_port": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          value  = a == 0 ? 32'(agc_l1_gain) : a == 1 ? 32'(agc_e5a_gain) : 32'(agc_e5b_gain);
          if (value != b)
            report($sformatf("line %0d: gain word %0d is %h, want %h", line_number, a, value, b));
        end
        "loose": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          loose_floor[int'(a)] = b;
        end
        "sym_least": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          sym_loose_symbols[int'(a)] = b;
          sym_loose_events[int'(a)] = c;
          sym_loose_seq[int'(a)] = 0;
        end
`ifdef RB_TB_LOAD
"load_check": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          if (load_monitor.check(a, b) != 0)
            report($sformatf("line %0d: full-load figures outside their limits", line_number));
          $display("load: %0d snapshot reads, least snapshot ring slack %0.1f%%",
                   tb_snap_pkg::reads, 100.0 * tb_snap_pkg::least_slack);
        end
        "job_check": begin
          fields = $sscanf(line, "%s %h", command, a);
          if (load_monitor.job_check(a) != 0)
            report($sformatf("line %0d: a lane job longer than %0d cycles", line_number, a));
        end
`endif
        "final": begin
          fields = $sscanf(line, "%s %h", command, a);
          final_check(a);
        end
`ifdef RB_TB_NETLIST
"link_take", "link_release": begin
          report($sformatf("line %0d: the netlist has no symbol link to drive", line_number));
        end
`else
        "link_take": begin
          force dut.sym_link.valid = link_valid;
          force dut.sym_link.item = link_item;
        end
        "link_release": begin
          release dut.sym_link.valid;
          release dut.sym_link.item;
        end
`endif
        "dec_ring": begin
          fields = $sscanf(line, "%s %h %h %h", command, a, b, c);
          dec_base = {b[7:0], a[31:12]};
          dec_size_log2 = c < 12 ? 12 : int'(c);
          dec_read = 0;
        end
        "dec_records": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          limit  = core_cycle + 64'(a);
          while (dec_left(
              b
          ) != 0 && core_cycle < limit) begin
            drain_dec();
            if (dec_left(b) != 0) repeat (2000) @(posedge core_clk);
          end
          if (dec_left(b) != 0)
            report($sformatf(
                   "line %0d: %0d decoder records missing after %0d cycles",
                   line_number,
                   dec_left(
                       b
                   ),
                   a
                   ));
        end
        "dec_drain": drain_dec();
        "dec_final": dec_final();
        "dec_latency": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          dec_latency_check(64'(a), b, line_number);
        end
        "dec_frame_latency": begin
          fields = $sscanf(line, "%s %h", command, a);
          dec_frame_latency(64'(a), dir, line_number);
        end
        "dec_mark": begin
          fields = $sscanf(line, "%s %h", command, a);
          dec_marks[a] = core_cycle;
        end
        "dec_after": begin
          fields = $sscanf(line, "%s %h %h", command, a, b);
          dec_after_check(a, b, line_number);
        end
        "link": begin
          fields = $sscanf(line, "%s %h", command, a);
          link_driver.send(a);
        end
        "end": break;
        default: report($sformatf("line %0d: unknown command %s", line_number, command));
      endcase
    end
    $fclose(handle);
  endtask

  // test sequence
  initial begin
    string dir;
    if (!$value$plusargs("case=%s", dir)) $fatal(1, "no +case=DIR");
    void'($value$plusargs("max_cycles=%d", max_cycles));
    samples.load(dir);
    load_expected(dir);
    load_symbols(dir);
    load_items(dir);
    load_acq_expected(dir);
    load_meas_expected(dir);
    link_driver.load(dir);
    load_dec_expected(dir);

    // the design state is undefined until each reset has been held for four cycles, so the
    // bound checkers are held off until then
    $assertoff(0, dut);
    fe_rst_n   = 1'b0;
    core_rst_n = 1'b0;
    repeat (4) @(posedge fe_clk);
    repeat (4) @(posedge core_clk);
    $asserton(0, dut);
    repeat (4) @(posedge fe_clk);
    fork
      begin
        repeat ($urandom_range(3)) @(posedge fe_clk);
        fe_rst_n <= 1'b1;
        fe_release_cycle = fe_cycle;
      end
      begin
        repeat ($urandom_range(12)) @(posedge core_clk);
        core_rst_n <= 1'b1;
      end
    join

    tb_snap_pkg::armed = 1'b1;
    tb_sym_pkg::armed  = 1'b1;
    run_script(dir);
    errors += memory.failures + host.failures + tb_sym_pkg::errors;
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "test failed with %0d problems", errors);
    $finish;
  end

endmodule
// verilator lint_on ZERODLY
