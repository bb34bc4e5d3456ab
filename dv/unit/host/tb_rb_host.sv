// verilator lint_off UNUSEDSIGNAL
// verilator lint_off WIDTHTRUNC
// the partner models read only the fields that a test checks, and channel
// numbers index arrays sized for the unit's eight channels
module tb_rb_host;
  import rb_pkg::*;

  localparam int unsigned L1Channels = 4;
  localparam int unsigned E5Channels = 4;
  localparam int unsigned Channels = L1Channels + E5Channels;
  localparam int unsigned Lanes = 2;
  localparam int unsigned RecordInputs = N_HOST_RINGS;
  localparam int unsigned FifoBeats = 32;
  localparam int unsigned Outstanding = 4;
  localparam int unsigned WatchdogCycles = 400000;

  // register offsets
  localparam logic [19:0] RegId = 20'h00000;
  localparam logic [19:0] RegVersion = 20'h00004;
  localparam logic [19:0] RegBuild = 20'h00008;
  localparam logic [19:0] RegCtrl = 20'h00010;
  localparam logic [19:0] RegE5Mode = 20'h00014;
  localparam logic [19:0] RegCmdStatus = 20'h00018;
  localparam logic [19:0] RegLate = 20'h00040;
  localparam logic [19:0] RegOverrun = 20'h00044;
  localparam logic [19:0] RegRefused = 20'h00048;
  localparam logic [19:0] RegIrqStatus = 20'h00080;
  localparam logic [19:0] RegIrqEnable = 20'h00084;
  localparam logic [19:0] RegIrqRaw = 20'h00088;

  function automatic logic [19:0] if_rate_lo(int stream);
    return 20'h00020 + 20'(8 * stream);
  endfunction

  function automatic logic [19:0] ring_reg(int ring, int offset);
    return 20'h00100 + 20'(64 * ring) + 20'(offset);
  endfunction

  function automatic logic [19:0] chan_reg(int chan, int offset);
    return 20'h10000 + 20'(256 * chan) + 20'(offset);
  endfunction

  localparam int RingBaseLo = 'h00;
  localparam int RingBaseHi = 'h04;
  localparam int RingSize = 'h08;
  localparam int RingWrIndex = 'h0C;
  localparam int RingRdIndex = 'h10;
  localparam int RingCtrl = 'h14;
  localparam int RingStatus = 'h18;
  localparam int RingDrops = 'h1C;
  localparam int RingRecords = 'h20;
  localparam int ChanCommit = 'h40;
  localparam int ChanStart = 'h44;
  localparam int ChanStop = 'h48;
  localparam int ChanStatus = 'h4C;
  localparam int ChanNextChunk = 'h50;
  localparam int ChanStartParam = 'h80;

  logic verbose = 1'b0;

  // clock, reset, watchdog
  logic clk;
  logic rst_pin_n = 1'b0;
  logic [2:0] rst_pipe = '0;
  logic rst_n;
  int unsigned cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1.222 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test did not finish in %0d cycles", cycle);
  end

  // AXI4-Lite host signals
  logic [19:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [19:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  // AXI4 memory signals
  logic [3:0] m_awid;
  logic [39:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic m_awvalid;
  logic m_awready;
  logic [127:0] m_wdata;
  logic [15:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready;
  logic [3:0] m_bid;
  logic [1:0] m_bresp;
  logic m_bvalid;
  logic m_bready;

  // partners
  rb_ctl_if ctl ();
  rb_chan_status_if chan_status ();
  rb_mem_wr_if mem_wr ();
  rb_record_if records[RecordInputs] ();
  rb_reg_if unit_reg[N_REG_UNITS] ();

  logic rec_valid[RecordInputs];
  logic rec_last[RecordInputs];
  logic [127:0] rec_data[RecordInputs];
  logic rec_ready[RecordInputs];

  for (genvar ring = 0; ring < RecordInputs; ring++) begin : g_records
    assign records[ring].valid = rec_valid[ring];
    assign records[ring].last = rec_last[ring];
    assign records[ring].data = rec_data[ring];
    assign records[ring].ring = ring_id_t'(ring);
    assign rec_ready[ring] = records[ring].ready;
  end

  logic e5_active;
  logic snapshot_active;
  logic [31:0] late_count;
  logic [31:0] overrun_count;
  logic [N_IRQ-1:0] irq_event;
  logic enable;
  e5_mode_t e5_mode;
  logic e5_mode_change;
  logic [N_STREAMS-1:0][IF_RATE_W-1:0] if_rate;
  logic irq;
  logic [Channels-1:0] chan_four_quad;

  rb_host #(
      .L1_CHANNELS  (L1Channels),
      .E5_CHANNELS  (E5Channels),
      .LANES        (Lanes),
      .RECORD_INPUTS(RecordInputs),
      .FIFO_BEATS   (FifoBeats),
      .OUTSTANDING  (Outstanding)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_pin_n      (rst_pin_n),
      .s_axil_awaddr  (awaddr),
      .s_axil_awprot  (3'b000),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (awready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (wstrb),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (wready),
      .s_axil_bresp   (bresp),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (bready),
      .s_axil_araddr  (araddr),
      .s_axil_arprot  (3'b000),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (arready),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (rready),
      .m_axi_awid     (m_awid),
      .m_axi_awaddr   (m_awaddr),
      .m_axi_awlen    (m_awlen),
      .m_axi_awsize   (m_awsize),
      .m_axi_awburst  (m_awburst),
      .m_axi_awcache  (m_awcache),
      .m_axi_awprot   (m_awprot),
      .m_axi_awvalid  (m_awvalid),
      .m_axi_awready  (m_awready),
      .m_axi_wdata    (m_wdata),
      .m_axi_wstrb    (m_wstrb),
      .m_axi_wlast    (m_wlast),
      .m_axi_wvalid   (m_wvalid),
      .m_axi_wready   (m_wready),
      .m_axi_bid      (m_bid),
      .m_axi_bresp    (m_bresp),
      .m_axi_bvalid   (m_bvalid),
      .m_axi_bready   (m_bready),
      .ctl            (ctl),
      .chan_status    (chan_status),
      .mem_wr         (mem_wr),
      .records        (records),
      .unit_reg       (unit_reg),
      .e5_active      (e5_active),
      .snapshot_active(snapshot_active),
      .late_count     (late_count),
      .overrun_count  (overrun_count),
      .fe_configured  (1'b1),
      .fe_e5_mode     (E5_FULL_BAND),
      .l1_drop_count  (32'd0),
      .e5_drop_count  (32'd0),
      .stream_written ('0),
      .stream_origin  ('0),
      .stream_running ('0),
      .irq_event      (irq_event),
      .enable         (enable),
      .e5_mode        (e5_mode),
      .e5_mode_change (e5_mode_change),
      .if_rate        (if_rate),
      .irq            (irq),
      .chan_four_quad (chan_four_quad)
  );

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // random backpressure settings, in percent of cycles ready
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int b_delay_max = 6;
  int lite_ready_pct = 60;

  function automatic logic chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // AXI4-Lite host tasks
  task automatic lite_aw(logic [19:0] addr, int delay);
    wait_cycles(delay);
    awaddr  = addr;
    awvalid = 1'b1;
    while (!awready) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = 'x;
  endtask

  task automatic lite_w(logic [31:0] data, logic [3:0] strobe, int delay);
    wait_cycles(delay);
    wdata  = data;
    wstrb  = strobe;
    wvalid = 1'b1;
    while (!wready) @(negedge clk);
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = 'x;
  endtask

  task automatic lite_b(output logic [1:0] resp);
    bready = chance(lite_ready_pct);
    while (!(bvalid && bready)) begin
      @(negedge clk);
      bready = chance(lite_ready_pct);
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic write_strobed(logic [19:0] addr, logic [31:0] data, logic [3:0] strobe,
                               output logic [1:0] resp);
    int aw_delay = $urandom_range(2);
    int w_delay = $urandom_range(2);
    if (verbose) $display("%0d write %05h %08h", cycle, addr, data);
    @(negedge clk);
    fork
      lite_aw(addr, aw_delay);
      lite_w(data, strobe, w_delay);
    join
    lite_b(resp);
  endtask

  task automatic write_resp(logic [19:0] addr, logic [31:0] data, output logic [1:0] resp);
    write_strobed(addr, data, 4'hf, resp);
  endtask

  task automatic write_reg(logic [19:0] addr, logic [31:0] data);
    logic [1:0] resp;
    write_strobed(addr, data, 4'hf, resp);
    if (resp != AXI_OKAY) fail($sformatf("write %05h answered %0d", addr, resp));
  endtask

  task automatic read_resp(logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp);
    if (verbose) $display("%0d read %05h", cycle, addr);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = chance(lite_ready_pct);
    while (!(rvalid && rready)) begin
      @(negedge clk);
      rready = chance(lite_ready_pct);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic read_reg(logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read_resp(addr, data, resp);
    if (resp != AXI_OKAY) fail($sformatf("read %05h answered %0d", addr, resp));
  endtask

  task automatic expect_reg(logic [19:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== expected)
      fail($sformatf("%s: %05h read %08h, expected %08h", what, addr, data, expected));
  endtask

  // scheduler partner model
  cfg_err_t sched_error;
  int ctl_ready_pct = 50;
  logic sched_commit_pending[Channels];
  logic sched_active[Channels];
  logic [GEN_W-1:0] sched_gen[Channels];
  logic [CHUNK_W-1:0] sched_next_chunk[Channels];
  int ctl_count;
  ctl_op_t last_op;
  logic [CH_W-1:0] last_ch;
  chan_cfg_t last_cfg;
  start_t last_start;
  int answer_delay_q[$];
  cfg_err_t answer_error_q[$];
  logic status_pending;
  logic [CH_W-1:0] status_ch;

  initial begin
    ctl.req_ready = 1'b0;
    ctl.resp_valid = 1'b0;
    ctl.resp_err = CFG_OK;
    chan_status.resp_valid = 1'b0;
    status_pending = 1'b0;
    ctl_count = 0;
    sched_error = CFG_OK;
    for (int chan = 0; chan < Channels; chan++) begin
      sched_commit_pending[chan] = 1'b0;
      sched_active[chan] = 1'b0;
      sched_gen[chan] = '0;
      sched_next_chunk[chan] = '0;
    end
    forever begin
      @(negedge clk);
      ctl.resp_valid = 1'b0;
      chan_status.resp_valid = 1'b0;
      if (!rst_n) begin
        answer_delay_q.delete();
        answer_error_q.delete();
        status_pending = 1'b0;
        ctl.req_ready  = 1'b0;
        continue;
      end

      // answer the oldest command
      if (answer_delay_q.size() != 0) begin
        if (answer_delay_q[0] == 0) begin
          void'(answer_delay_q.pop_front());
          ctl.resp_valid = 1'b1;
          ctl.resp_err   = answer_error_q.pop_front();
        end else begin
          answer_delay_q[0]--;
        end
      end

      // status lookup answered one cycle after the request
      if (status_pending) begin
        chan_status.resp_valid = 1'b1;
        chan_status.active = sched_active[status_ch];
        chan_status.busy = status_ch[0];
        chan_status.update_pending = status_ch[1];
        chan_status.commit_pending = sched_commit_pending[status_ch];
        chan_status.start_pending = 1'b0;
        chan_status.gen = sched_gen[status_ch];
        chan_status.next_chunk = sched_next_chunk[status_ch];
      end
      status_pending = chan_status.req_valid;
      status_ch = chan_status.req_ch;

      // take commands
      ctl.req_ready = chance(ctl_ready_pct);
      if (ctl.req_valid && ctl.req_ready) begin
        ctl_count++;
        last_op = ctl.req_op;
        last_ch = ctl.req_ch;
        last_cfg = ctl.req_cfg;
        last_start = ctl.req_start;
        answer_delay_q.push_back($urandom_range(1, 6));
        answer_error_q.push_back(sched_error);
        if (ctl.req_op == CTL_COMMIT && sched_error == CFG_OK) begin
          sched_commit_pending[ctl.req_ch] = 1'b1;
        end
      end
    end
  end

  // code unit partner model
  int mem_ready_pct = 50;
  mem_target_t mem_target_q[$];
  logic [11:0] mem_addr_q[$];
  logic [255:0] mem_data_q[$];

  initial begin
    mem_wr.ready = 1'b0;
    forever begin
      @(negedge clk);
      mem_wr.ready = rst_n && chance(mem_ready_pct);
      if (mem_wr.valid && mem_wr.ready) begin
        mem_target_q.push_back(mem_wr.target);
        mem_addr_q.push_back(mem_wr.addr);
        mem_data_q.push_back(mem_wr.data);
      end
    end
  end

  // unit register models: a unit answers word addresses with bit 9 set with an error, and
  // otherwise holds what was written, or a pattern of unit and address
  int unit_ready_pct = 60;
  int unit_delay_min = 1;
  int unit_delay_max = 4;
  int unit_accepts[N_REG_UNITS];
  logic unit_last_write[N_REG_UNITS];
  logic [REG_ADDR_W-1:0] unit_last_addr[N_REG_UNITS];
  logic [31:0] unit_last_wdata[N_REG_UNITS];
  logic [3:0] unit_last_wstrb[N_REG_UNITS];

  function automatic logic [31:0] unit_pattern(int unit, logic [REG_ADDR_W-1:0] addr);
    return {8'(unit + 1), 8'h5a, addr};
  endfunction

  for (genvar unit = 0; unit < N_REG_UNITS; unit++) begin : g_unit_model
    logic [31:0] held[logic [REG_ADDR_W-1:0]];

    initial begin
      int delay;
      logic pending;
      logic pending_err;
      logic [31:0] pending_data;
      unit_reg[unit].req_ready = 1'b0;
      unit_reg[unit].resp_valid = 1'b0;
      unit_reg[unit].resp_err = 1'b0;
      unit_reg[unit].resp_rdata = '0;
      unit_accepts[unit] = 0;
      pending = 1'b0;
      forever begin
        @(negedge clk);
        unit_reg[unit].resp_valid = 1'b0;
        unit_reg[unit].resp_err   = 1'b0;
        unit_reg[unit].resp_rdata = '0;
        if (!rst_n) begin
          unit_reg[unit].req_ready = 1'b0;
          pending = 1'b0;
          held.delete();
          continue;
        end
        if (pending) begin
          if (delay == 0) begin
            unit_reg[unit].resp_valid = 1'b1;
            unit_reg[unit].resp_err = pending_err;
            unit_reg[unit].resp_rdata = pending_data;
            pending = 1'b0;
          end else begin
            delay--;
          end
        end
        unit_reg[unit].req_ready = chance(unit_ready_pct);
        if (unit_reg[unit].req_valid && unit_reg[unit].req_ready) begin
          logic [REG_ADDR_W-1:0] addr;
          if (pending) fail($sformatf("unit %0d got a second request before its answer", unit));
          addr = unit_reg[unit].req_addr;
          unit_accepts[unit]++;
          unit_last_write[unit] = unit_reg[unit].req_write;
          unit_last_addr[unit] = addr;
          unit_last_wdata[unit] = unit_reg[unit].req_wdata;
          unit_last_wstrb[unit] = unit_reg[unit].req_wstrb;
          pending = 1'b1;
          pending_err = addr[9];
          pending_data = held.exists(addr) ? held[addr] : unit_pattern(unit, addr);
          if (unit_reg[unit].req_write) begin
            if (!addr[9]) held[addr] = unit_reg[unit].req_wdata;
            pending_data = 32'hdead_beef;
          end
          delay = $urandom_range(unit_delay_max - unit_delay_min) + unit_delay_min - 1;
        end
      end
    end
  end

  function automatic int unit_accept_total();
    int total;
    total = 0;
    for (int unit = 0; unit < N_REG_UNITS; unit++) total += unit_accepts[unit];
    return total;
  endfunction

  // AXI4 memory model
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int          beats;
  } burst_t;

  logic [127:0] memory[logic [35:0]];
  burst_t aw_queue[$];
  logic [127:0] w_queue[$];
  logic w_last_queue[$];
  burst_t b_queue[$];
  logic [1:0] b_resp_queue[$];
  int b_timer;
  int burst_count;
  int error_burst[$];
  int decode_error_burst[$];
  logic hold_b;
  int b_credit;
  int max_beats_seen;

  task automatic memory_reset();
    aw_queue.delete();
    w_queue.delete();
    w_last_queue.delete();
    b_queue.delete();
    b_resp_queue.delete();
    b_timer = 0;
  endtask

  initial begin
    m_awready = 1'b0;
    m_wready = 1'b0;
    m_bvalid = 1'b0;
    m_bid = '0;
    m_bresp = '0;
    burst_count = 0;
    hold_b = 1'b0;
    b_credit = -1;
    max_beats_seen = 0;
    memory_reset();
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        memory_reset();
        m_awready = 1'b0;
        m_wready  = 1'b0;
        m_bvalid  = 1'b0;
        continue;
      end

      // write responses, in issue order
      if (m_bvalid && m_bready) begin
        m_bvalid = 1'b0;
        b_timer  = $urandom_range(b_delay_max);
      end
      if (!m_bvalid && b_queue.size() != 0 && !hold_b && b_credit != 0) begin
        if (b_timer == 0) begin
          burst_t burst;
          if (b_credit > 0) b_credit--;
          burst = b_queue.pop_front();
          m_bid = burst.id;
          m_bresp = b_resp_queue.pop_front();
          m_bvalid = 1'b1;
        end else begin
          b_timer--;
        end
      end

      // address channel
      m_awready = chance(aw_ready_pct);
      if (m_awvalid && m_awready) begin
        burst_t burst;
        burst.id = m_awid;
        burst.addr = m_awaddr;
        burst.beats = int'(m_awlen) + 1;
        if (m_awsize != 3'd4 || m_awburst != 2'b01) fail("burst is not INCR of 16-byte beats");
        if (burst.beats > 16) fail($sformatf("burst of %0d beats", burst.beats));
        if ((m_awaddr & 40'hfff) + 40'(16 * burst.beats) > 40'h1000) begin
          fail($sformatf("burst at %010h of %0d beats crosses 4 KB", m_awaddr, burst.beats));
        end
        if (burst.beats > max_beats_seen) max_beats_seen = burst.beats;
        aw_queue.push_back(burst);
      end

      // data channel
      m_wready = chance(w_ready_pct);
      if (m_wvalid && m_wready) begin
        if (m_wstrb != 16'hffff) fail("partial write strobes");
        w_queue.push_back(m_wdata);
        w_last_queue.push_back(m_wlast);
      end

      // whole bursts land in memory
      if (aw_queue.size() != 0 && w_queue.size() >= aw_queue[0].beats) begin
        burst_t burst;
        logic [1:0] resp;
        burst = aw_queue.pop_front();
        for (int beat = 0; beat < burst.beats; beat++) begin
          logic last;
          last = w_last_queue.pop_front();
          memory[36'((burst.addr>>4)+40'(beat))] = w_queue.pop_front();
          if (last != (beat == burst.beats - 1)) fail("wlast misplaced");
        end
        resp = AXI_OKAY;
        foreach (error_burst[index]) begin
          if (error_burst[index] == burst_count) resp = AXI_SLVERR;
        end
        foreach (decode_error_burst[index]) begin
          if (decode_error_burst[index] == burst_count) resp = AXI_DECERR;
        end
        burst_count++;
        b_queue.push_back(burst);
        b_resp_queue.push_back(resp);
      end
    end
  end

  // record sources
  int sent_ids[RecordInputs][$];
  int next_id;

  function automatic logic [127:0] beat_data(int ring, int id, int chan, int len, int beat);
    rec_header_t header;
    header = '0;
    header.rec_type = rec_type_t'(4'(ring + 1));
    header.ch = CH_W'(chan);
    header.length_beats = 4'(len);
    header.seq = SEQ_W'(id);
    if (beat == 0) return {32'(ring), 32'(id), 64'(header)};
    return {32'(ring), 32'(id), 32'(beat), 32'h5a5a_0000 + 32'(beat)};
  endfunction

  task automatic send_record(int ring, int chan, int len, int gap_pct);
    int id;
    id = next_id++;
    sent_ids[ring].push_back(id);
    for (int beat = 0; beat < len; beat++) begin
      @(negedge clk);
      while (chance(
          gap_pct
      )) begin
        rec_valid[ring] = 1'b0;
        @(negedge clk);
      end
      rec_valid[ring] = 1'b1;
      rec_last[ring]  = beat == len - 1;
      rec_data[ring]  = beat_data(ring, id, chan, len, beat);
    end
    @(negedge clk);
    rec_valid[ring] = 1'b0;
    rec_last[ring]  = 1'b0;
  endtask

  // ring readback as software sees it
  int delivered_ids[RecordInputs][$];
  int software_rd[RecordInputs];
  logic [39:0] ring_base_addr[RecordInputs];
  int ring_size_log2[RecordInputs];

  task automatic setup_ring(int ring, logic [39:0] base, int size_log2);
    ring_base_addr[ring] = base;
    ring_size_log2[ring] = size_log2;
    software_rd[ring] = 0;
    delivered_ids[ring].delete();
    write_reg(ring_reg(ring, RingBaseLo), base[31:0]);
    write_reg(ring_reg(ring, RingBaseHi), 32'(base[39:32]));
    write_reg(ring_reg(ring, RingSize), 32'(size_log2));
    write_reg(ring_reg(ring, RingCtrl), 32'h1);
  endtask

  // read every record between the read and write index and free the space
  task automatic drain_ring(int ring, int len, logic free_space);
    logic [31:0] wr_index;
    int size;
    size = 1 << ring_size_log2[ring];
    read_reg(ring_reg(ring, RingWrIndex), wr_index);
    while (software_rd[ring] != int'(wr_index)) begin
      logic [127:0] beat0;
      logic [39:0] addr;
      int id;
      addr = ring_base_addr[ring] + 40'(software_rd[ring]);
      beat0 = memory[36'(addr>>4)];
      id = int'(beat0[95:64]);
      if (beat0[127:96] != 32'(ring))
        fail($sformatf("ring %0d holds a record of ring %0d", ring, beat0[127:96]));
      for (int beat = 0; beat < len; beat++) begin
        logic [127:0] expected;
        expected = beat_data(ring, id, int'(beat0[14:8]), len, beat);
        if (memory[36'((addr>>4)+40'(beat))] !== expected) begin
          fail($sformatf(
               "ring %0d record %0d beat %0d is %032h, expected %032h",
               ring,
               id,
               beat,
               memory[36'((addr>>4)+40'(beat))],
               expected
               ));
        end
      end
      delivered_ids[ring].push_back(id);
      software_rd[ring] = (software_rd[ring] + 16 * len) % size;
    end
    if (free_space) write_reg(ring_reg(ring, RingRdIndex), 32'(software_rd[ring]));
  endtask

  // delivered records must keep the order in which they were sent
  task automatic check_order(int ring);
    int position;
    position = 0;
    for (int index = 0; index < delivered_ids[ring].size(); index++) begin
      while (position < sent_ids[ring].size() &&
             sent_ids[ring][position] != delivered_ids[ring][index]) begin
        position++;
      end
      if (position == sent_ids[ring].size()) begin
        fail($sformatf(
             "ring %0d record %0d delivered out of order or never sent",
             ring,
             delivered_ids[ring][index]
             ));
        return;
      end
      position++;
    end
  endtask

  task automatic wait_quiet(int cycles);
    int quiet;
    quiet = 0;
    while (quiet < cycles) begin
      @(negedge clk);
      if (m_awvalid || m_wvalid || m_bvalid || aw_queue.size() != 0 || b_queue.size() != 0)
        quiet = 0;
      else quiet++;
    end
  endtask

  // the reset pin reaches the unit three edges later, as through the block's reset synchronizer
  always @(posedge clk) rst_pipe <= {rst_pipe[1:0], rst_pin_n};
  assign rst_n = rst_pipe[2];

  // every AXI valid is low at each edge from the first one with the pin low
  always @(posedge clk) begin
    if (rst_pin_n === 1'b0 && (m_awvalid !== 1'b0 || m_wvalid !== 1'b0 || bvalid !== 1'b0 ||
                               rvalid !== 1'b0)) begin
      fail("an AXI valid output is high at an edge with the reset pin low");
    end
  end

  // reset, with every input idle; returns at the first negedge with the synchronized reset high
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_pin_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    for (int ring = 0; ring < RecordInputs; ring++) begin
      rec_valid[ring] = 1'b0;
      rec_last[ring]  = 1'b0;
      rec_data[ring]  = '0;
    end
    while (rst_n !== 1'b0) @(negedge clk);
    wait_cycles(cycles);
    rst_pin_n = 1'b1;
    while (rst_n !== 1'b1) @(negedge clk);
  endtask

  // write and read issued together, both responses taken as they come
  task automatic paired_access(logic [19:0] addr, logic [31:0] value, output logic [31:0] data);
    logic got_b;
    logic got_r;
    @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = value;
    wstrb   = 4'hf;
    wvalid  = 1'b1;
    araddr  = addr;
    arvalid = 1'b1;
    if (!awready || !wready || !arready) fail("paired access not taken at once");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b1;
    bready  = 1'b1;
    got_b   = 1'b0;
    got_r   = 1'b0;
    while (!(got_b && got_r)) begin
      if (bvalid) got_b = 1'b1;
      if (rvalid) begin
        got_r = 1'b1;
        data  = rdata;
      end
      @(negedge clk);
    end
    rready = 1'b0;
    bready = 1'b0;
  endtask

  // register reset values, read and write
  task automatic test_registers();
    logic [31:0] data;
    logic [1:0] resp;
    int changes;

    expect_reg(RegId, 32'h5242_4753, "ID");
    expect_reg(RegVersion, 32'h0001_0000, "VERSION");
    expect_reg(RegBuild, 32'h0052_0404, "BUILD");
    expect_reg(RegCtrl, 32'h0, "CTRL reset");
    expect_reg(RegE5Mode, 32'h0, "E5_MODE reset");
    expect_reg(RegCmdStatus, 32'h0, "CMD_STATUS reset");
    expect_reg(RegRefused, 32'h0, "REFUSED_COUNT reset");
    expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS reset");
    expect_reg(RegIrqEnable, 32'h0, "IRQ_ENABLE reset");
    expect_reg(RegIrqRaw, 32'h0, "IRQ_RAW reset");
    expect_reg(RegLate, late_count, "LATE_COUNT");
    expect_reg(RegOverrun, overrun_count, "OVERRUN_COUNT");
    for (int stream = 0; stream < 4; stream++) begin
      expect_reg(if_rate_lo(stream), 32'h0, "IF_RATE_LO reset");
      expect_reg(if_rate_lo(stream) + 20'h4, 32'h0, "IF_RATE_HI reset");
    end
    for (int ring = 0; ring < N_HOST_RINGS; ring++) begin
      expect_reg(ring_reg(ring, RingBaseLo), 32'h0, "BASE_LO reset");
      expect_reg(ring_reg(ring, RingBaseHi), 32'h0, "BASE_HI reset");
      expect_reg(ring_reg(ring, RingSize), 32'd12, "SIZE reset");
      expect_reg(ring_reg(ring, RingWrIndex), 32'h0, "WR_INDEX reset");
      expect_reg(ring_reg(ring, RingRdIndex), 32'h0, "RD_INDEX reset");
      expect_reg(ring_reg(ring, RingCtrl), 32'h0, "RING CTRL reset");
      expect_reg(ring_reg(ring, RingStatus), 32'h0, "RING STATUS reset");
      expect_reg(ring_reg(ring, RingDrops), 32'h0, "DROP_COUNT reset");
      expect_reg(ring_reg(ring, RingRecords), 32'h0, "RECORD_COUNT reset");
    end
    if (enable !== 1'b0 || irq !== 1'b0 || e5_mode !== E5_FULL_BAND || chan_four_quad !== '0) begin
      fail("outputs after reset");
    end

    // control and strobes
    write_reg(RegCtrl, 32'h1);
    expect_reg(RegCtrl, 32'h1, "CTRL");
    if (enable !== 1'b1) fail("enable output");
    write_strobed(RegCtrl, 32'h0, 4'h0, resp);
    expect_reg(RegCtrl, 32'h1, "CTRL kept under a zero strobe");
    write_reg(RegId, 32'h0);
    expect_reg(RegId, 32'h5242_4753, "ID after a write");

    // E5 mode, accepted and refused
    changes = 0;
    fork
      begin
        repeat (40) begin
          @(negedge clk);
          if (e5_mode_change) changes++;
        end
      end
      write_reg(RegE5Mode, 32'h1);
    join
    if (changes != 1 || e5_mode !== E5_SIDEBAND) fail("E5 mode change not sent once");
    e5_active = 1'b1;
    write_reg(RegE5Mode, 32'h0);
    e5_active = 1'b0;
    expect_reg(RegE5Mode, 32'h1, "E5 mode kept after a refusal");
    read_reg(RegCmdStatus, data);
    if (data[15:12] != 4'(CFG_ERR_E5_MODE)) fail("E5 refusal error code");
    expect_reg(RegRefused, 32'h1, "REFUSED_COUNT after the E5 refusal");
    expect_reg(RegIrqRaw, 32'h100, "IRQ_RAW after the E5 refusal");
    snapshot_active = 1'b1;
    write_reg(RegE5Mode, 32'h0);
    snapshot_active = 1'b0;
    expect_reg(RegE5Mode, 32'h1, "E5 mode kept during a snapshot");
    expect_reg(RegRefused, 32'h2, "REFUSED_COUNT after the snapshot refusal");

    // IF rates take effect with the high word
    write_reg(if_rate_lo(1), 32'h89ab_cdef);
    wait_cycles(2);
    if (if_rate[1] !== 48'h0) fail("IF rate changed before its high word");
    expect_reg(if_rate_lo(1), 32'h0, "IF_RATE_LO before the high word");
    write_reg(if_rate_lo(1) + 20'h4, 32'hffff_1234);
    if (if_rate[1] !== 48'h1234_89ab_cdef) fail($sformatf("IF rate %012h", if_rate[1]));
    expect_reg(if_rate_lo(1), 32'h89ab_cdef, "IF_RATE_LO");
    expect_reg(if_rate_lo(1) + 20'h4, 32'h1234, "IF_RATE_HI");

    // interrupts
    write_reg(RegIrqEnable, 32'hffff_ffff);
    expect_reg(RegIrqEnable, 32'((1 << N_IRQ) - 1), "IRQ_ENABLE");
    @(negedge clk);
    irq_event[IRQ_LOCK] = 1'b1;
    @(negedge clk);
    irq_event[IRQ_LOCK] = 1'b0;
    expect_reg(RegIrqRaw, 32'h300, "IRQ_RAW after a lock event");
    expect_reg(RegIrqStatus, 32'h300, "IRQ_STATUS");
    if (irq !== 1'b1) fail("irq not raised");
    write_reg(RegIrqEnable, 32'h100);
    expect_reg(RegIrqStatus, 32'h100, "IRQ_STATUS masked");
    write_reg(RegIrqStatus, 32'h200);
    expect_reg(RegIrqRaw, 32'h100, "IRQ_RAW after clearing a disabled cause");
    write_reg(RegIrqStatus, 32'h100);
    expect_reg(RegIrqRaw, 32'h0, "IRQ_RAW cleared");
    if (irq !== 1'b0) fail("irq still high");

    // ring registers
    write_reg(ring_reg(2, RingSize), 32'd5);
    expect_reg(ring_reg(2, RingSize), 32'd12, "SIZE below 12");
    write_reg(ring_reg(2, RingSize), 32'd14);
    expect_reg(ring_reg(2, RingSize), 32'd14, "SIZE");
    write_reg(ring_reg(2, RingBaseLo), 32'h1234_5678);
    expect_reg(ring_reg(2, RingBaseLo), 32'h1234_5000, "BASE_LO");
    write_reg(ring_reg(2, RingBaseHi), 32'hffff_ffab);
    expect_reg(ring_reg(2, RingBaseHi), 32'hab, "BASE_HI");
    write_reg(ring_reg(2, RingRdIndex), 32'hffff_ffff);
    expect_reg(ring_reg(2, RingRdIndex), 32'h3ff0, "RD_INDEX within the size");
    write_reg(ring_reg(2, RingCtrl), 32'h1);
    expect_reg(ring_reg(2, RingCtrl), 32'h1, "ring ENABLE");
    write_resp(ring_reg(2, RingSize), 32'd13, resp);
    if (resp != AXI_SLVERR) fail("SIZE write while enabled not refused");
    expect_reg(ring_reg(2, RingSize), 32'd14, "SIZE kept");
    expect_reg(ring_reg(2, RingRdIndex), 32'h3ff0, "RD_INDEX kept");
    write_reg(ring_reg(2, RingCtrl), 32'h2);
    expect_reg(ring_reg(2, RingCtrl), 32'h0, "REARM reads zero and ENABLE cleared");
    write_reg(ring_reg(2, RingBaseLo), 32'h0001_0000);
    expect_reg(ring_reg(2, RingRdIndex), 32'h0, "RD_INDEX cleared by a base write");

    // the decoder ring follows the acquisition ring and keeps its own settings
    write_reg(ring_reg(RING_DEC, RingSize), 32'd16);
    write_reg(ring_reg(RING_DEC, RingBaseLo), 32'h7654_3210);
    write_reg(ring_reg(RING_DEC, RingBaseHi), 32'h0000_0012);
    write_reg(ring_reg(RING_DEC, RingRdIndex), 32'h0000_1238);
    expect_reg(ring_reg(RING_DEC, RingSize), 32'd16, "decoder ring SIZE");
    expect_reg(ring_reg(RING_DEC, RingBaseLo), 32'h7654_3000, "decoder ring BASE_LO");
    expect_reg(ring_reg(RING_DEC, RingBaseHi), 32'h12, "decoder ring BASE_HI");
    expect_reg(ring_reg(RING_DEC, RingRdIndex), 32'h1230, "decoder ring RD_INDEX");
    expect_reg(ring_reg(RING_ACQ, RingSize), 32'd12, "acquisition ring SIZE untouched");
    expect_reg(ring_reg(RING_ACQ, RingBaseLo), 32'h0, "acquisition ring BASE_LO untouched");
    write_reg(ring_reg(RING_DEC, RingCtrl), 32'h1);
    expect_reg(ring_reg(RING_DEC, RingCtrl), 32'h1, "decoder ring ENABLE");
    expect_reg(ring_reg(RING_ACQ, RingCtrl), 32'h0, "acquisition ring still disabled");
    write_resp(ring_reg(RING_DEC, RingBaseLo), 32'h0, resp);
    if (resp != AXI_SLVERR) fail("decoder ring BASE_LO write while enabled not refused");
    write_reg(ring_reg(RING_DEC, RingCtrl), 32'h0);

    // a read and a write in the same cycle, after a read and after a write
    read_reg(RegCtrl, data);
    paired_access(RegCtrl, 32'h0, data);
    if (data !== 32'h0) fail("after a read, the paired read did not follow the write");
    write_reg(RegCtrl, 32'h1);
    paired_access(RegCtrl, 32'h0, data);
    if (data !== 32'h1) fail("after a write, the paired read did not go first");
    expect_reg(RegCtrl, 32'h0, "CTRL after the paired write");
    write_reg(RegCtrl, 32'h1);
    expect_reg(RegCtrl, 32'h1, "CTRL after the paired write");

    // channel status
    sched_active[3] = 1'b1;
    sched_gen[3] = 2'd2;
    sched_next_chunk[3] = 32'h0123_4567;
    expect_reg(chan_reg(3, ChanStatus), 32'h0000_0047, "channel STATUS");
    expect_reg(chan_reg(3, ChanNextChunk), 32'h0123_4567, "NEXT_CHUNK");
    expect_reg(chan_reg(3, ChanCommit), 32'h0, "COMMIT reads zero");
  endtask

  // unmapped addresses answer SLVERR
  task automatic test_unmapped();
    logic [19:0] unmapped[$] = '{
        20'h0000C,
        20'h0001C,
        20'h00058,
        20'h0008C,
        20'h000BC,
        20'h00124,
        20'h001E4,
        20'h00224,
        20'h0023C,
        20'h00240,
        20'h00FFC,
        20'h07000,
        20'h0F000,
        20'h10054,
        20'h1007C,
        20'h10800,
        20'h108C0,
        20'h17FFC,
        20'h17F00,
        20'h18000,
        20'h1FFFC,
        20'h40800,
        20'h47FFC,
        20'h48800,
        20'h4FFFC,
        20'h58000,
        20'h5FFFC,
        20'hFFFFC
    };
    logic [19:0] quiet[$] = '{20'h20000, 20'h3FFFC, 20'h40000, 20'h48000, 20'h10040, 20'h10048};
    logic [31:0] data;
    logic [1:0] resp;

    foreach (unmapped[index]) begin
      read_resp(unmapped[index], data, resp);
      if (resp != AXI_SLVERR || data != 32'h0) begin
        fail($sformatf("read of %05h answered %0d with %08h", unmapped[index], resp, data));
      end
      write_resp(unmapped[index], 32'hffff_ffff, resp);
      if (resp != AXI_SLVERR) fail($sformatf("write of %05h answered %0d", unmapped[index], resp));
    end
    foreach (quiet[index]) begin
      read_resp(quiet[index], data, resp);
      if (resp != AXI_OKAY || data != 32'h0) begin
        fail($sformatf("read of %05h answered %0d with %08h", quiet[index], resp, data));
      end
    end
    write_resp(chan_reg(1, ChanStatus), 32'hffff_ffff, resp);
    if (resp != AXI_OKAY) fail("write to channel STATUS not ignored");
    if (ctl_count != 0 || mem_target_q.size() != 0 || unit_accept_total() != 0) begin
      fail("an unmapped access reached a partner");
    end
    expect_reg(RegIrqRaw, 32'h0, "no interrupt from unmapped accesses");
  endtask

  // one forwarded access and the request that the unit saw
  task automatic forward_case(logic [19:0] addr, logic write, int unit, logic [REG_ADDR_W-1:0] word,
                              logic [31:0] value, logic [3:0] strobe, logic [1:0] expected_resp,
                              logic [31:0] expected_data);
    logic [31:0] data;
    logic [1:0] resp;
    int accepts_before;
    accepts_before = unit_accepts[unit];
    if (write) write_strobed(addr, value, strobe, resp);
    else read_resp(addr, data, resp);
    if (resp != expected_resp) begin
      fail($sformatf(
           "%s of %05h answered %0d, expected %0d",
           write ? "write" : "read",
           addr,
           resp,
           expected_resp
           ));
    end
    if (!write && data !== expected_data) begin
      fail($sformatf("read of %05h gave %08h, expected %08h", addr, data, expected_data));
    end
    if (unit_accepts[unit] != accepts_before + 1) begin
      fail($sformatf("%05h did not reach unit %0d exactly once", addr, unit));
    end
    if (unit_last_write[unit] !== write || unit_last_addr[unit] !== word) begin
      fail($sformatf(
           "%05h reached unit %0d as %0d %04h, expected %0d %04h",
           addr,
           unit,
           unit_last_write[unit],
           unit_last_addr[unit],
           write,
           word
           ));
    end
    if (write && (unit_last_wdata[unit] !== value || unit_last_wstrb[unit] !== strobe)) begin
      fail($sformatf(
           "%05h reached unit %0d with data %08h strobe %h",
           addr,
           unit,
           unit_last_wdata[unit],
           unit_last_wstrb[unit]
           ));
    end
  endtask

  // accesses in the unit ranges and the loop's channel registers
  task automatic test_forward();
    logic [31:0] data;
    logic [1:0] resp;
    int total;

    // every unit, first and last word, written and read back
    for (int unit = 0; unit < N_REG_UNITS; unit++) begin
      logic [19:0] base;
      base = 20'(REG_UNIT_BASE * (unit + 1));
      forward_case(base, 1'b0, unit, 16'h0000, 32'h0, 4'h0, AXI_OKAY, unit_pattern(unit, 16'h0000));
      forward_case(base + 20'h7FC, 1'b1, unit, 16'h01FF, 32'h1234_0000 + 32'(unit), 4'hf, AXI_OKAY,
                   32'h0);
      forward_case(base + 20'h7FC, 1'b0, unit, 16'h01FF, 32'h0, 4'h0, AXI_OKAY,
                   32'h1234_0000 + 32'(unit));
      forward_case(base + 20'h12, 1'b1, unit, 16'h0004, 32'hcafe_f00d, 4'h5, AXI_OKAY, 32'h0);

      // error answers become SLVERR and read as zero
      forward_case(base + 20'h800, 1'b0, unit, 16'h0200, 32'h0, 4'h0, AXI_SLVERR, 32'h0);
      forward_case(base + 20'hFFC, 1'b1, unit, 16'h03FF, 32'hffff_ffff, 4'hf, AXI_SLVERR, 32'h0);
    end

    // loop channel registers of the first and last channel
    forward_case(chan_reg(0, 'hC0), 1'b1, REG_UNIT_LOOP, 16'h8000, 32'h0bad_cafe, 4'hf, AXI_OKAY,
                 32'h0);
    forward_case(chan_reg(0, 'hC0), 1'b0, REG_UNIT_LOOP, 16'h8000, 32'h0, 4'h0, AXI_OKAY,
                 32'h0bad_cafe);
    forward_case(chan_reg(Channels - 1, 'hFC), 1'b0, REG_UNIT_LOOP,
                 16'h8000 + 16'(16 * (Channels - 1) + 15), 32'h0, 4'h0, AXI_OKAY, unit_pattern(
                 REG_UNIT_LOOP, 16'h8000 + 16'(16 * (Channels - 1) + 15)));
    forward_case(chan_reg(5, 'hE4), 1'b1, REG_UNIT_LOOP, 16'h8000 + 16'(16 * 5 + 9), 32'h55aa_1234,
                 4'hc, AXI_OKAY, 32'h0);

    // decoder code memory window, first and last entry
    forward_case(20'h50000, 1'b1, REG_UNIT_DEC, 16'h8000, 32'h0003_f123, 4'hf, AXI_OKAY, 32'h0);
    forward_case(20'h50000, 1'b0, REG_UNIT_DEC, 16'h8000, 32'h0, 4'h0, AXI_OKAY, 32'h0003_f123);
    forward_case(20'h57FFC, 1'b0, REG_UNIT_DEC, 16'h9FFF, 32'h0, 4'h0, AXI_SLVERR, 32'h0);
    forward_case(20'h5246A, 1'b1, REG_UNIT_DEC, 16'h8000 + 16'('h246A >> 2), 32'h0000_1234, 4'h3,
                 AXI_OKAY, 32'h0);

    // late answers, and a unit that is slow to take the request
    unit_delay_min = 40;
    unit_delay_max = 120;
    unit_ready_pct = 5;
    forward_case(20'h02020, 1'b0, REG_UNIT_MEAS, 16'h0008, 32'h0, 4'h0, AXI_OKAY, unit_pattern(
                 REG_UNIT_MEAS, 16'h0008));
    forward_case(20'h05A00, 1'b1, REG_UNIT_LOOP, 16'h0280, 32'h1, 4'hf, AXI_SLVERR, 32'h0);
    forward_case(20'h03004, 1'b1, REG_UNIT_ACQ, 16'h0001, 32'h7777_8888, 4'hf, AXI_OKAY, 32'h0);
    forward_case(20'h03004, 1'b0, REG_UNIT_ACQ, 16'h0001, 32'h0, 4'h0, AXI_OKAY, 32'h7777_8888);
    unit_delay_min = 1;
    unit_delay_max = 4;
    unit_ready_pct = 60;

    // global registers still answer between forwarded accesses
    write_reg(RegCtrl, 32'h1);
    expect_reg(RegCtrl, 32'h1, "CTRL between forwarded accesses");

    // a unit access in the first cycle after reset, while the unit is slow
    total = unit_accept_total();
    unit_ready_pct = 30;
    apply_reset(4);
    #0.1;
    if (!arready) fail("AR not open in the first cycle after reset");
    araddr  = 20'h04008;
    arvalid = 1'b1;
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    if (rresp != AXI_OKAY || rdata != unit_pattern(REG_UNIT_COMB, 16'h0002)) begin
      fail($sformatf("first read after reset answered %0d with %08h", rresp, rdata));
    end
    @(negedge clk);
    rready = 1'b0;
    if (unit_last_addr[REG_UNIT_COMB] !== 16'h0002) fail("first read after reset forwarded wrong");
    if (unit_accept_total() != total + 1) fail("first read after reset not forwarded once");
    unit_ready_pct = 60;
    read_resp(20'h02000 + 20'h7FC, data, resp);
    if (resp != AXI_OKAY || data != unit_pattern(REG_UNIT_MEAS, 16'h01FF)) begin
      fail("read of a unit register after reset");
    end
  endtask

  // every interrupt cause from its event input, raised, masked and cleared
  task automatic test_irq_causes();
    logic [31:0] data;
    write_reg(RegIrqEnable, 32'((1 << N_IRQ) - 1));
    for (int cause = 0; cause < N_IRQ; cause++) begin
      @(negedge clk);
      irq_event[cause] = 1'b1;
      @(negedge clk);
      irq_event[cause] = 1'b0;
      expect_reg(RegIrqRaw, 32'(1) << cause, $sformatf("IRQ_RAW after cause %0d", cause));
      expect_reg(RegIrqStatus, 32'(1) << cause, $sformatf("IRQ_STATUS after cause %0d", cause));
      if (irq !== 1'b1) fail($sformatf("irq not raised by cause %0d", cause));
      write_reg(RegIrqEnable, 32'((1 << N_IRQ) - 1) & ~(32'(1) << cause));
      #0.1;
      if (irq !== 1'b0) fail($sformatf("irq not masked for cause %0d", cause));
      write_reg(RegIrqStatus, 32'(1) << cause);
      expect_reg(RegIrqRaw, 32'h0, $sformatf("IRQ_RAW after clearing cause %0d", cause));
      write_reg(RegIrqEnable, 32'((1 << N_IRQ) - 1));
    end
    write_reg(RegIrqEnable, 32'hffff_ffff);
    expect_reg(RegIrqEnable, 32'h0000_ffff, "IRQ_ENABLE holds 16 causes");
    read_reg(RegIrqRaw, data);
    if (data != 32'h0) fail("IRQ_RAW not clear at the end");
  endtask

  // a lane configuration that passes every check
  function automatic lane_cfg_t valid_lane();
    lane_cfg_t lane;
    lane = '0;
    lane.code_len = 14'd1023;
    lane.int_len = 8'd1;
    lane.el_off = 12'd512;
    lane.vel_off = 12'd1024;
    lane.sym_per_chip = 4'd1;
    return lane;
  endfunction

  task automatic write_config(int chan, chan_cfg_t config_value);
    logic [511:0] bits;
    bits = config_value;
    for (int word = 0; word < 16; word++) write_reg(chan_reg(chan, 4 * word), bits[32*word+:32]);
  endtask

  task automatic wait_command();
    logic [31:0] data;
    do begin
      read_reg(RegCmdStatus, data);
    end while (data[0]);
  endtask

  // commit one configuration and check the outcome
  task automatic commit_case(int chan, lane_cfg_t lane, cfg_err_t expected, string what);
    chan_cfg_t config_value;
    logic [31:0] data;
    int sent_before;
    int refused_before;

    config_value = '0;
    config_value.lane = lane;
    config_value.loop.pll_k1 = 16'h1234;
    write_config(chan, config_value);
    read_reg(RegRefused, data);
    refused_before = int'(data);
    sent_before = ctl_count;
    write_reg(chan_reg(chan, ChanCommit), 32'h0);
    wait_command();
    read_reg(chan_reg(chan, ChanStatus), data);
    if (data[15:12] != 4'(expected)) begin
      fail($sformatf("%s: channel %0d error %0d, expected %0d", what, chan, data[15:12], expected));
    end
    read_reg(RegCmdStatus, data);
    if (data[15:12] != 4'(expected) || data[10:4] != 7'(chan) || data[2:1] != 2'(CTL_COMMIT)) begin
      fail($sformatf("%s: CMD_STATUS %08h", what, data));
    end
    if (expected == CFG_OK || sched_error != CFG_OK) begin
      if (ctl_count != sent_before + 1) fail($sformatf("%s: commit not sent", what));
      else if (last_op != CTL_COMMIT || last_ch != CH_W'(chan) || last_cfg != config_value) begin
        fail($sformatf("%s: commit request differs from the shadow", what));
      end
      sched_commit_pending[chan] = 1'b0;
    end
    if (expected == CFG_OK) begin
      expect_reg(RegRefused, 32'(refused_before), {what, ": refusal counted"});
    end else begin
      if (sched_error == CFG_OK && ctl_count != sent_before) begin
        fail($sformatf("%s: refused commit was sent", what));
      end
      expect_reg(RegRefused, 32'(refused_before + 1), {what, ": refusal not counted"});
      read_reg(RegIrqRaw, data);
      if (!data[IRQ_CFG_ERROR]) fail($sformatf("%s: no configuration interrupt", what));
      write_reg(RegIrqStatus, 32'hfff);
    end
  endtask

  task automatic test_commit_checks();
    lane_cfg_t lane;
    write_reg(RegIrqEnable, 32'hfff);

    commit_case(5, valid_lane(), CFG_OK, "valid");
    lane = valid_lane();
    lane.code_len = 14'd510;
    commit_case(5, lane, CFG_ERR_CODE_LEN, "code 510");
    lane = valid_lane();
    lane.code_len = 14'd0;
    commit_case(5, lane, CFG_ERR_CODE_LEN, "code 0");
    lane = valid_lane();
    lane.code_len = 14'd511;
    commit_case(5, lane, CFG_OK, "code 511");
    lane = valid_lane();
    lane.el_off = 12'd2049;
    lane.vel_off = 12'd2049;
    commit_case(5, lane, CFG_ERR_TAP_OFF, "el 2049");
    lane = valid_lane();
    lane.vel_off = 12'd2049;
    commit_case(5, lane, CFG_ERR_TAP_OFF, "vel 2049");
    lane = valid_lane();
    lane.el_off = 12'd600;
    lane.vel_off = 12'd599;
    commit_case(5, lane, CFG_ERR_TAP_OFF, "vel below el");
    lane = valid_lane();
    lane.el_off = 12'd2048;
    lane.vel_off = 12'd2048;
    commit_case(5, lane, CFG_OK, "el and vel 2048");
    lane = valid_lane();
    lane.altboc = 1'b1;
    lane.el_off = 12'd169;
    commit_case(5, lane, CFG_ERR_ALTBOC_EL, "AltBOC spacing 0.33 chip");
    lane = valid_lane();
    lane.altboc = 1'b1;
    lane.el_off = 12'd168;
    commit_case(5, lane, CFG_OK, "AltBOC spacing at the limit");
    lane = valid_lane();
    lane.int_len = 8'd0;
    commit_case(5, lane, CFG_ERR_INT_LEN, "int_len 0");
    lane = valid_lane();
    lane.sec[2].base = 11'd2000;
    lane.sec[2].len = 12'd49;
    commit_case(5, lane, CFG_ERR_SEC, "secondary past 2048");
    lane = valid_lane();
    lane.sec[3].base = 11'd0;
    lane.sec[3].len = 12'd2049;
    commit_case(5, lane, CFG_ERR_SEC, "secondary length 2049");
    lane = valid_lane();
    lane.sec[2].base = 11'd2000;
    lane.sec[2].len = 12'd48;
    commit_case(5, lane, CFG_OK, "secondary at 2048");
    lane = valid_lane();
    lane.sym_per_chip = 4'd0;
    commit_case(5, lane, CFG_ERR_SYM, "sym 0");
    lane = valid_lane();
    lane.split = 1'b1;
    commit_case(5, lane, CFG_ERR_SYM, "split BPSK");
    lane = valid_lane();
    lane.split = 1'b1;
    lane.lobe_ratio = 16'd3072;
    commit_case(5, lane, CFG_OK, "split BOC");
    lane = valid_lane();
    lane.sideband_sel = 1'b1;
    commit_case(1, lane, CFG_ERR_STREAM, "L1 sideband");
    lane = valid_lane();
    lane.altboc = 1'b1;
    lane.el_off = 12'd100;
    commit_case(1, lane, CFG_ERR_STREAM, "L1 AltBOC");
    lane = valid_lane();
    lane.sideband_sel = 1'b1;
    commit_case(4, lane, CFG_OK, "E5 sideband");
    lane = valid_lane();
    lane.code_len = 14'd0;
    lane.int_len = 8'd0;
    lane.sym_per_chip = 4'd0;
    commit_case(6, lane, CFG_ERR_CODE_LEN, "lowest code wins");
    lane = valid_lane();
    lane.int_len = 8'd0;
    lane.altboc = 1'b1;
    lane.el_off = 12'd300;
    commit_case(7, lane, CFG_ERR_ALTBOC_EL, "AltBOC before int_len");

    // symbol lengths and synchronization modes
    lane = valid_lane();
    lane.sym.mode = sym_mode_t'(2'd3);
    commit_case(5, lane, CFG_ERR_SYNC, "symbol mode 3");
    lane = valid_lane();
    lane.int_len = 8'd3;
    lane.sym.len0 = 5'd20;
    commit_case(5, lane, CFG_OK, "symbols off, length not checked");
    lane.sym.mode = SYM_HISTOGRAM;
    commit_case(5, lane, CFG_ERR_SYNC, "int_len 3 into 20 epochs");
    lane.int_len = 8'd4;
    commit_case(5, lane, CFG_OK, "int_len 4 into 20 epochs");
    lane.int_len = 8'd20;
    commit_case(5, lane, CFG_OK, "int_len 20 into 20 epochs");
    lane.int_len = 8'd40;
    commit_case(5, lane, CFG_ERR_SYNC, "int_len 40 above 20 epochs");
    lane.int_len  = 8'd32;
    lane.sym.len0 = 5'd0;
    commit_case(5, lane, CFG_OK, "int_len 32 into length 0");
    lane.int_len = 8'd16;
    commit_case(5, lane, CFG_OK, "int_len 16 into length 0");
    lane.int_len = 8'd33;
    commit_case(5, lane, CFG_ERR_SYNC, "int_len 33 above length 0");
    lane.int_len = 8'd255;
    commit_case(5, lane, CFG_ERR_SYNC, "int_len 255 above length 0");
    lane = valid_lane();
    lane.split = 1'b1;
    lane.lobe_ratio = 16'd3072;
    lane.int_len = 8'd2;
    lane.sym.mode = SYM_SECONDARY;
    lane.sym.len0 = 5'd4;
    lane.sym.len1 = 5'd5;
    commit_case(5, lane, CFG_OK, "second length without lobe streams");
    lane.sym.lobes = 1'b1;
    commit_case(5, lane, CFG_ERR_SYNC, "second length 5 with int_len 2");
    lane.sym.len1 = 5'd0;
    commit_case(5, lane, CFG_OK, "second length 0 with int_len 2");
    lane.sym.len0 = 5'd5;
    commit_case(5, lane, CFG_ERR_SYNC, "first length 5 with int_len 2");
    lane.sym.len0 = 5'd4;
    lane.sym.len1 = 5'd5;
    lane.sym.mode = SYM_HISTOGRAM;
    commit_case(5, lane, CFG_OK, "second length ignored by the histogram");
    lane.sym.mode = SYM_SECONDARY;
    lane.split = 1'b0;
    commit_case(5, lane, CFG_OK, "second length ignored without split");
    lane = valid_lane();
    lane.sideband_sel = 1'b1;
    lane.sym.mode = sym_mode_t'(2'd3);
    commit_case(1, lane, CFG_ERR_STREAM, "stream before synchronization");

    // scheduler refusals are latched the same way
    sched_error = CFG_ERR_BUSY;
    commit_case(2, valid_lane(), CFG_ERR_BUSY, "scheduler busy");
    sched_error = CFG_OK;
  endtask

  // one commit of a channel with the given PLL type, and the per-channel flags after its answer
  task automatic four_quad_case(int chan, pll_type_t pll_type, lane_cfg_t lane,
                                logic [Channels-1:0] expected, string what);
    chan_cfg_t config_value;
    config_value = '0;
    config_value.lane = lane;
    config_value.loop.pll_type = pll_type;
    write_config(chan, config_value);
    write_reg(chan_reg(chan, ChanCommit), 32'h0);
    wait_command();
    sched_commit_pending[chan] = 1'b0;
    if (chan_four_quad !== expected) begin
      fail($sformatf("%s: four-quadrant flags %b, expected %b", what, chan_four_quad, expected));
    end
  endtask

  // the committed PLL type per channel, as the decoder sees it
  task automatic test_four_quad();
    lane_cfg_t bad_lane;
    logic [Channels-1:0] expected;
    bad_lane = valid_lane();
    bad_lane.int_len = 8'd0;
    expected = '0;

    expected[5] = 1'b1;
    four_quad_case(5, PLL_FOUR_QUAD, valid_lane(), expected, "accepted commit");
    four_quad_case(5, PLL_COSTAS, bad_lane, expected, "commit refused by a check");
    sched_error = CFG_ERR_BUSY;
    four_quad_case(5, PLL_COSTAS, valid_lane(), expected, "commit refused by the scheduler");
    sched_error = CFG_OK;
    expected[Channels-1] = 1'b1;
    four_quad_case(Channels - 1, PLL_FOUR_QUAD, valid_lane(), expected, "last channel");
    expected[0] = 1'b1;
    four_quad_case(0, PLL_FOUR_QUAD, valid_lane(), expected, "first channel");

    // starts and stops leave the flags alone, the next accepted commit clears one
    write_reg(chan_reg(5, ChanStop), 32'h0);
    wait_command();
    write_reg(chan_reg(5, ChanStart), 32'h0);
    wait_command();
    if (chan_four_quad !== expected) fail("four-quadrant flags changed by a start or stop");
    expected[5] = 1'b0;
    four_quad_case(5, PLL_COSTAS, valid_lane(), expected, "Costas commit");

    // a core reset clears every flag
    apply_reset(4);
    if (chan_four_quad !== '0) fail("four-quadrant flags kept through reset");
  endtask

  // shadow access, commit capture, start and stop
  task automatic test_shadow();
    logic [511:0] shadow;
    logic [511:0] start_words;
    logic [31:0] data;
    logic [1:0] resp;
    lane_cfg_t lane;
    chan_cfg_t config_value;

    // every shadow word reads as zero after reset
    for (int word = 0; word < 16; word++) begin
      expect_reg(chan_reg(7, 4 * word), 32'h0, "shadow reset");
      expect_reg(chan_reg(7, ChanStartParam + 4 * word), 32'h0, "start parameter reset");
    end

    for (int word = 0; word < 16; word++) shadow[32*word+:32] = $urandom();
    lane = valid_lane();
    shadow[255:0] = lane;
    for (int word = 0; word < 16; word++) write_reg(chan_reg(2, 4 * word), shadow[32*word+:32]);
    for (int word = 0; word < 16; word++) begin
      expect_reg(chan_reg(2, 4 * word), shadow[32*word+:32], "shadow word");
    end

    // byte strobes on a shadow word
    write_strobed(chan_reg(2, 36), 32'haabb_ccdd, 4'b0101, resp);
    shadow[32*9+:32] = {shadow[32*9+24+:8], 8'hbb, shadow[32*9+8+:8], 8'hdd};
    expect_reg(chan_reg(2, 36), shadow[32*9+:32], "strobed shadow word");

    // the commit captures the shadow and locks it
    write_reg(chan_reg(2, ChanCommit), 32'h0);
    wait_command();
    if (ctl_count != 1 || last_op != CTL_COMMIT || last_cfg != chan_cfg_t'(shadow)) begin
      fail("commit did not carry the shadow");
    end
    write_resp(chan_reg(2, 8), 32'hdead_beef, resp);
    if (resp != AXI_SLVERR) fail("shadow write during a pending commit not refused");
    expect_reg(chan_reg(2, 8), shadow[64+:32], "shadow kept during a pending commit");
    write_reg(chan_reg(2, ChanStartParam), 32'h1111_2222);
    write_reg(chan_reg(3, 8), 32'h3333_4444);
    expect_reg(chan_reg(3, 8), 32'h3333_4444, "other channel's shadow");
    read_reg(chan_reg(2, ChanStatus), data);
    if (!data[3]) fail("COMMIT_PENDING not shown");
    sched_commit_pending[2] = 1'b0;
    write_reg(chan_reg(2, 8), 32'hdead_beef);
    shadow[64+:32] = 32'hdead_beef;
    expect_reg(chan_reg(2, 8), 32'hdead_beef, "shadow write after the commit applied");

    // start parameters
    for (int word = 0; word < 16; word++) start_words[32*word+:32] = $urandom();
    start_words[511:480] = '0;
    for (int word = 0; word < 16; word++) begin
      write_reg(chan_reg(2, ChanStartParam + 4 * word), start_words[32*word+:32]);
    end
    for (int word = 0; word < 16; word++) begin
      expect_reg(chan_reg(2, ChanStartParam + 4 * word), start_words[32*word+:32], "start word");
    end
    write_reg(chan_reg(2, ChanStart), 32'h0);
    wait_command();
    if (ctl_count != 2 || last_op != CTL_START || last_start.ch != 7'd2 ||
        last_start.nco != nco_state_t'(start_words[255:0]) ||
        last_start.chunk != start_words[287:256] ||
        last_start.carr_rate != start_words[319:288] ||
        last_start.code_rate != start_words[351:320] ||
        last_start.lfsr != lfsr_states_t'(start_words[463:352])) begin
      fail("start request differs from the start parameters");
    end

    // stop, and a refused command
    write_reg(chan_reg(6, ChanStop), 32'h0);
    wait_command();
    if (ctl_count != 3 || last_op != CTL_STOP || last_ch != 7'd6) fail("stop not sent");
    sched_error = CFG_ERR_START_WINDOW;
    write_reg(chan_reg(6, ChanStart), 32'h0);
    wait_command();
    sched_error = CFG_OK;
    read_reg(chan_reg(6, ChanStatus), data);
    if (data[15:12] != 4'(CFG_ERR_START_WINDOW)) fail("start refusal not latched");
    read_reg(chan_reg(2, ChanStatus), data);
    if (data[15:12] != 4'(CFG_OK)) fail("other channel's error changed");
    expect_reg(RegRefused, 32'h1, "REFUSED_COUNT after a start refusal");
    read_reg(RegIrqRaw, data);
    if (!data[IRQ_CFG_ERROR]) fail("no interrupt for a start refusal");

    // commands back to back keep one outstanding
    fork
      write_reg(chan_reg(0, ChanStop), 32'h0);
    join
    write_reg(chan_reg(1, ChanStop), 32'h0);
    wait_command();
    if (ctl_count != 6 || last_ch != 7'd1) fail("back-to-back commands lost");
    config_value = chan_cfg_t'(shadow);
    if (config_value.lane.code_len != lane.code_len) fail("shadow lane half changed");
  endtask

  // staged writes of the memory windows
  task automatic expect_mem_word(mem_target_t target, logic [11:0] addr, logic [255:0] data,
                                 string what);
    if (mem_target_q.size() != 1) begin
      fail($sformatf("%s: %0d words sent", what, mem_target_q.size()));
    end else begin
      mem_target_t got_target = mem_target_q.pop_front();
      logic [11:0] got_addr = mem_addr_q.pop_front();
      logic [255:0] got_data = mem_data_q.pop_front();
      if (got_target != target || got_addr != addr || got_data != data) begin
        fail($sformatf("%s: got %0d %03h %064h", what, got_target, got_addr, got_data));
      end
    end
    mem_target_q.delete();
    mem_addr_q.delete();
    mem_data_q.delete();
  endtask

  task automatic test_staging();
    logic [255:0] word;
    logic [ 31:0] data;

    for (int index = 0; index < 8; index++) word[32*index+:32] = $urandom();
    for (int index = 0; index < 8; index++) begin
      write_reg(20'h20000 + 20'(32 * 5 + 4 * index), word[32*index+:32]);
      if (index < 7 && mem_target_q.size() != 0) fail("word sent before word 7");
    end
    expect_mem_word(MEM_CODE_RAM, 12'd5, word, "code word in order");

    write_reg(20'h20000 + 20'(32 * 9 + 12), 32'h3333_3333);
    write_reg(20'h20000 + 20'(32 * 9 + 4), 32'h1111_1111);
    write_reg(20'h20000 + 20'(32 * 9 + 28), 32'h7777_7777);
    word = '0;
    word[32*3+:32] = 32'h3333_3333;
    word[32*1+:32] = 32'h1111_1111;
    word[32*7+:32] = 32'h7777_7777;
    expect_mem_word(MEM_CODE_RAM, 12'd9, word, "partial gather out of order");

    write_reg(20'h20000 + 20'(32 * 10 + 8), 32'h2222_2222);
    write_reg(20'h20000 + 20'(32 * 11 + 16), 32'h4444_4444);
    write_reg(20'h20000 + 20'(32 * 11 + 28), 32'h7777_0000);
    word = '0;
    word[32*4+:32] = 32'h4444_4444;
    word[32*7+:32] = 32'h7777_0000;
    expect_mem_word(MEM_CODE_RAM, 12'd11, word, "gather restarted by a new address");

    write_reg(20'h3FFE0, 32'h0000_0001);
    write_strobed(20'h3FFE0, 32'haaaa_bb00, 4'b1110, data[1:0]);
    write_reg(20'h3FFFC, 32'h8000_0000);
    word = '0;
    word[31:0] = 32'haaaa_bb01;
    word[255:224] = 32'h8000_0000;
    expect_mem_word(MEM_CODE_RAM, 12'hfff, word, "strobes merged in the stage");

    write_reg(20'h40000 + 20'(256 * 3 + 64 + 28), 32'h5555_0001);
    word = '0;
    word[255:224] = 32'h5555_0001;
    expect_mem_word(MEM_SECONDARY, 12'(3 * 8 + 2), word, "secondary word");

    write_reg(20'h48000 + 20'(32 * 17), 32'habcd_0017);
    write_reg(20'h48000 + 20'(32 * 17 + 28), 32'h0);
    word = '0;
    word[31:0] = 32'habcd_0017;
    expect_mem_word(MEM_SLOT, 12'd17, word, "slot descriptor");

    // a different target with the same word address restarts the gather
    write_reg(20'h20000 + 20'(32 * 2), 32'h1);
    write_reg(20'h48000 + 20'(32 * 2 + 28), 32'h2);
    word = '0;
    word[255:224] = 32'h2;
    expect_mem_word(MEM_SLOT, 12'd2, word, "target change restarts the gather");
    expect_reg(20'h20000, 32'h0, "code window reads zero");
  endtask

  // records of four rings with random backpressure
  task automatic test_dma();
    int lengths[N_HOST_RINGS] = '{8, 4, 2, 4, 8};
    int counts[N_HOST_RINGS] = '{70, 90, 120, 60, 50};
    logic [39:0] bases[N_HOST_RINGS] = '{
        40'h12_3456_0000,
        40'h00_8000_2000,
        40'hff_ffff_8000,
        40'h00_0000_1000,
        40'h00_0400_0000
    };
    int sizes[N_HOST_RINGS] = '{13, 13, 14, 12, 12};
    logic done;
    logic [31:0] data;
    int drops;

    for (int ring = 0; ring < N_HOST_RINGS; ring++) setup_ring(ring, bases[ring], sizes[ring]);
    write_reg(RegIrqEnable, 32'hffff);
    done = 1'b0;
    fork
      begin
        fork
          for (int index = 0; index < counts[0]; index++) send_record(0, index % 8, lengths[0], 30);
          for (int index = 0; index < counts[1]; index++) send_record(1, index % 8, lengths[1], 40);
          for (int index = 0; index < counts[2]; index++) send_record(2, index % 8, lengths[2], 50);
          for (int index = 0; index < counts[3]; index++) send_record(3, index % 8, lengths[3], 20);
          for (int index = 0; index < counts[4]; index++) send_record(4, index % 8, lengths[4], 60);
        join
        wait_quiet(200);
        done = 1'b1;
      end
      while (!done) begin
        for (int ring = 0; ring < N_HOST_RINGS; ring++) drain_ring(ring, lengths[ring], 1'b1);
      end
    join
    for (int ring = 0; ring < N_HOST_RINGS; ring++) begin
      drain_ring(ring, lengths[ring], 1'b1);
      check_order(ring);
      expect_reg(ring_reg(ring, RingRecords), 32'(delivered_ids[ring].size()), "RECORD_COUNT");
      read_reg(ring_reg(ring, RingDrops), data);
      drops = int'(data);
      if (drops + delivered_ids[ring].size() != counts[ring]) begin
        fail($sformatf(
             "ring %0d: %0d delivered and %0d dropped of %0d",
             ring,
             delivered_ids[ring].size(),
             drops,
             counts[ring]
             ));
      end
      expect_reg(ring_reg(ring, RingStatus), 32'h0, "ring status");
      $display("ring %0d: %0d delivered, %0d dropped", ring, delivered_ids[ring].size(), drops);
    end
    $display("longest burst %0d beats", max_beats_seen);
    read_reg(RegIrqRaw, data);
    if (data[3:0] != 4'hf || !data[IRQ_DEC_RING]) fail("ring interrupts not raised");
  endtask

  // a full host ring makes records wait, then drop
  task automatic test_ring_full();
    logic [31:0] data;

    setup_ring(0, 40'h00_4000_0000, 12);
    for (int index = 0; index < 40; index++) begin
      send_record(0, 1, 8, 20);
      wait_cycles($urandom_range(8, 30));
    end
    wait_quiet(100);
    expect_reg(ring_reg(0, RingRecords), 32'd31, "records in a full 4 KB ring");
    expect_reg(ring_reg(0, RingDrops), 32'd5, "records dropped while the ring was full");
    expect_reg(ring_reg(0, RingWrIndex), 32'd3968, "WR_INDEX of a full ring");
    read_reg(RegIrqRaw, data);
    if (!data[IRQ_RECORD_DROP]) fail("no drop interrupt");
    drain_ring(0, 8, 1'b1);
    wait_quiet(100);
    expect_reg(ring_reg(0, RingRecords), 32'd35, "waiting records written after space freed");
    expect_reg(ring_reg(0, RingDrops), 32'd5, "drops after space freed");
    drain_ring(0, 8, 1'b1);
    check_order(0);
    for (int index = 0; index < 35; index++) begin
      if (delivered_ids[0][index] != sent_ids[0][index])
        fail("full ring delivered the wrong records");
    end
    if (delivered_ids[0].size() != 35) fail("full ring delivered records twice");
  endtask

  // an error response among outstanding bursts
  task automatic test_dma_error();
    logic [31:0] data;
    logic [1:0] resp;
    int first;

    setup_ring(0, 40'h00_7000_0000, 12);
    write_reg(RegIrqEnable, 32'hfff);
    send_record(0, 3, 8, 0);
    wait_quiet(50);
    expect_reg(ring_reg(0, RingRecords), 32'd1, "first record");
    expect_reg(ring_reg(0, RingWrIndex), 32'd128, "WR_INDEX after the first record");

    // three bursts outstanding, the first answered SLVERR
    hold_b = 1'b1;
    first  = burst_count;
    error_burst.push_back(first);
    for (int index = 0; index < 3; index++) begin
      send_record(0, 3, 8, 0);
      while (b_queue.size() != index + 1) @(negedge clk);
    end
    expect_reg(ring_reg(0, RingStatus), 32'h8, "ring busy with three bursts");
    b_credit = 1;
    hold_b   = 1'b0;
    while (b_credit != 0 || m_bvalid) @(negedge clk);
    wait_cycles(4);
    expect_reg(ring_reg(0, RingStatus), 32'hd, "ring stopped on SLVERR with bursts outstanding");
    write_resp(ring_reg(0, RingCtrl), 32'h3, resp);
    if (resp != AXI_SLVERR) fail("re-arm with bursts outstanding not refused");
    read_reg(RegIrqRaw, data);
    if (!data[IRQ_AXI_ERROR]) fail("no AXI error interrupt");

    // a record while stopped, then the rest of the responses
    send_record(0, 3, 8, 0);
    b_credit = 2;
    wait_quiet(60);
    b_credit = -1;
    expect_reg(ring_reg(0, RingStatus), 32'h5, "ring stopped and idle");
    expect_reg(ring_reg(0, RingRecords), 32'd1, "no record delivered after the error");
    expect_reg(ring_reg(0, RingDrops), 32'd4, "failed, later and stopped records dropped");
    expect_reg(ring_reg(0, RingWrIndex), 32'd128, "WR_INDEX at the failed burst");

    // re-arm resumes at the failed burst
    write_reg(ring_reg(0, RingCtrl), 32'h3);
    expect_reg(ring_reg(0, RingStatus), 32'h0, "ring running after re-arm");
    send_record(0, 3, 8, 0);
    wait_quiet(60);
    expect_reg(ring_reg(0, RingRecords), 32'd2, "record after re-arm");
    expect_reg(ring_reg(0, RingWrIndex), 32'd256, "WR_INDEX after re-arm");
    drain_ring(0, 8, 1'b1);
    if (delivered_ids[0].size() != 2 || delivered_ids[0][0] != sent_ids[0][0] ||
        delivered_ids[0][1] != sent_ids[0][5]) begin
      fail("re-armed ring holds the wrong records");
    end
    error_burst.delete();
  endtask

  // a decode error stops the ring as a slave error does
  task automatic test_dma_decerr();
    logic [31:0] data;

    setup_ring(0, 40'h00_7200_0000, 12);
    write_reg(RegIrqEnable, 32'hfff);
    send_record(0, 6, 8, 0);
    wait_quiet(50);
    expect_reg(ring_reg(0, RingRecords), 32'd1, "first record");

    decode_error_burst.push_back(burst_count);
    send_record(0, 6, 8, 0);
    wait_quiet(60);
    expect_reg(ring_reg(0, RingStatus), 32'h7, "ring stopped on DECERR");
    read_reg(RegIrqRaw, data);
    if (!data[IRQ_AXI_ERROR]) fail("no AXI error interrupt");
    expect_reg(ring_reg(0, RingRecords), 32'd1, "no record delivered after the error");
    expect_reg(ring_reg(0, RingDrops), 32'd1, "failed record dropped");
    expect_reg(ring_reg(0, RingWrIndex), 32'd128, "WR_INDEX at the failed burst");

    // re-arm resumes at the failed burst
    write_reg(ring_reg(0, RingCtrl), 32'h3);
    expect_reg(ring_reg(0, RingStatus), 32'h0, "ring running after re-arm");
    send_record(0, 6, 8, 0);
    wait_quiet(60);
    expect_reg(ring_reg(0, RingRecords), 32'd2, "record after re-arm");
    expect_reg(ring_reg(0, RingWrIndex), 32'd256, "WR_INDEX after re-arm");
    drain_ring(0, 8, 1'b1);
    if (delivered_ids[0].size() != 2 || delivered_ids[0][0] != sent_ids[0][0] ||
        delivered_ids[0][1] != sent_ids[0][2]) begin
      fail("re-armed ring holds the wrong records");
    end
    decode_error_burst.delete();
  endtask

  // whole records waiting in the FIFO when an error response stops the ring
  task automatic test_dma_error_held();
    logic [31:0] data;
    int bursts_before;

    setup_ring(0, 40'h00_7100_0000, 12);
    write_reg(RegIrqEnable, 32'hfff);
    send_record(0, 5, 8, 0);
    wait_quiet(50);
    expect_reg(ring_reg(0, RingRecords), 32'd1, "first record");

    // fill every outstanding slot, one record a burst
    hold_b = 1'b1;
    error_burst.push_back(burst_count);
    for (int index = 0; index < Outstanding; index++) begin
      send_record(0, 5, 8, 0);
      while (b_queue.size() != index + 1) @(negedge clk);
    end

    // three more records become whole behind them and must wait
    for (int index = 0; index < 3; index++) send_record(0, 5, 8, 0);
    wait_cycles(40);
    bursts_before = burst_count;
    if (aw_queue.size() != 0 || m_awvalid) fail("burst issued past the outstanding limit");
    expect_reg(ring_reg(0, RingDrops), 32'd0, "no drop before the error");
    read_reg(RegIrqRaw, data);
    if (data[IRQ_RECORD_DROP]) fail("drop raised before the error");

    // the first outstanding burst fails, the rest are answered OKAY
    hold_b = 1'b0;
    wait_quiet(100);
    if (burst_count != bursts_before) begin
      fail($sformatf("%0d bursts written after the ring stopped", burst_count - bursts_before));
    end
    expect_reg(ring_reg(0, RingStatus), 32'h5, "ring stopped and idle");
    expect_reg(ring_reg(0, RingRecords), 32'd1, "nothing delivered after the error");
    expect_reg(ring_reg(0, RingDrops), 32'(Outstanding + 3),
               "outstanding and waiting records dropped");
    expect_reg(ring_reg(0, RingWrIndex), 32'd128, "WR_INDEX at the failed burst");
    read_reg(RegIrqRaw, data);
    if (!data[IRQ_AXI_ERROR]) fail("no AXI error interrupt");
    if (!data[IRQ_RECORD_DROP]) fail("no drop interrupt");
    error_burst.delete();

    // after re-arm only new records reach the ring, from the failed offset
    write_reg(ring_reg(0, RingCtrl), 32'h3);
    expect_reg(ring_reg(0, RingStatus), 32'h0, "ring running after re-arm");
    send_record(0, 5, 8, 0);
    wait_quiet(60);
    expect_reg(ring_reg(0, RingRecords), 32'd2, "record after re-arm");
    expect_reg(ring_reg(0, RingDrops), 32'(Outstanding + 3), "drops after re-arm");
    expect_reg(ring_reg(0, RingWrIndex), 32'd256, "WR_INDEX after re-arm");
    drain_ring(0, 8, 1'b1);
    if (delivered_ids[0].size() != 2 || delivered_ids[0][0] != sent_ids[0][0] ||
        delivered_ids[0][1] != sent_ids[0][Outstanding+4]) begin
      fail("re-armed ring holds a record that was held at the error");
    end
  endtask

  // core reset in mid-burst, then accesses in the first cycle after it
  task automatic test_reset();
    logic [31:0] data;
    logic [ 1:0] resp;

    setup_ring(0, 40'h00_0100_0000, 12);
    write_reg(RegCtrl, 32'h1);
    w_ready_pct = 15;
    fork
      begin
        for (int index = 0; index < 20; index++) send_record(0, 2, 8, 10);
      end
      begin
        while (!(m_wvalid && aw_queue.size() != 0)) @(negedge clk);
        wait_cycles(3);
      end
    join_any
    disable fork;
    if (!m_wvalid) fail("reset not taken in mid-burst");

    // reset for a few cycles, then every port in the first cycle after it
    apply_reset(5);
    #0.1;
    if (!awready || !wready || !arready || rec_ready[0] !== 1'b1) begin
      fail("ports not open in the first cycle after reset");
    end
    awaddr = RegIrqEnable;
    awvalid = 1'b1;
    wdata = 32'h0000_0fff;
    wstrb = 4'hf;
    wvalid = 1'b1;
    araddr = RegId;
    arvalid = 1'b1;
    rec_valid[0] = 1'b1;
    rec_last[0] = 1'b1;
    rec_data[0] = beat_data(0, 999, 1, 1, 0);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    rec_valid[0] = 1'b0;
    rec_last[0] = 1'b0;
    if (m_awvalid || m_wvalid) fail("DMA active right after reset");
    lite_b(resp);
    if (resp != AXI_OKAY) fail("first write after reset refused");
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    if (rdata != 32'h5242_4753 || rresp != AXI_OKAY) fail("first read after reset");
    @(negedge clk);
    rready = 1'b0;
    w_ready_pct = 70;

    expect_reg(RegIrqEnable, 32'hfff, "write in the first cycle after reset");
    expect_reg(RegCtrl, 32'h0, "CTRL after reset");
    expect_reg(ring_reg(0, RingCtrl), 32'h0, "ring disabled after reset");
    expect_reg(ring_reg(0, RingRecords), 32'h0, "RECORD_COUNT after reset");
    expect_reg(ring_reg(0, RingWrIndex), 32'h0, "WR_INDEX after reset");
    expect_reg(ring_reg(0, RingDrops), 32'h1, "record in the first cycle taken and dropped");
    wait_cycles(50);
    if (aw_queue.size() != 0 || b_queue.size() != 0) fail("bursts issued after reset");

    // normal operation afterwards
    sent_ids[0].delete();
    setup_ring(0, 40'h00_0100_0000, 12);
    for (int index = 0; index < 10; index++) send_record(0, 2, 8, 10);
    wait_quiet(100);
    drain_ring(0, 8, 1'b1);
    if (delivered_ids[0].size() != 10) fail("records after reset not delivered");
    check_order(0);
  endtask

  initial begin
    string test;
    int seed;
    errors = 0;
    cycle = 0;
    next_id = 1;
    e5_active = 1'b0;
    snapshot_active = 1'b0;
    late_count = 32'h0000_1234;
    overrun_count = 32'h0000_0056;
    irq_event = '0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    verbose = $test$plusargs("VERBOSE");
    void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", test)) test = "registers";
    apply_reset(8);
    wait_cycles(2);

    case (test)
      "registers": test_registers();
      "unmapped": test_unmapped();
      "shadow": test_shadow();
      "commit_checks": test_commit_checks();
      "four_quad": test_four_quad();
      "staging": test_staging();
      "dma": test_dma();
      "ring_full": test_ring_full();
      "dma_error": test_dma_error();
      "dma_decerr": test_dma_decerr();
      "dma_error_held": test_dma_error_held();
      "reset": test_reset();
      "forward": test_forward();
      "irq_causes": test_irq_causes();
      default: fail($sformatf("unknown test %s", test));
    endcase

    wait_cycles(20);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
