module rb_loop_regs
  import rb_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           rb_reg_if.unit              regs,
    // aiding read by a discriminator set taken this cycle
    input  logic                       loop_take,
    input  logic          [  CH_W-1:0] loop_ch,
    output logic                       loop_aid_valid,
    output logic                       loop_monitor,
    output logic signed   [RATE_W-1:0] loop_aid_rate,
    output loop_limits_t               limits,
    output logic                       rmw_busy,
    // status reads
    input  logic                       state_free,
    output logic                       status_read,
    output logic          [  CH_W-1:0] status_ch,
    input  logic                       status_started,
    // verilator lint_off UNUSEDSIGNAL
    // the status register shows a part of the state word
    input  loop_state_t                status_data,
    // verilator lint_on UNUSEDSIGNAL
    // event counts
    input  logic                       sp_step,
    input  logic                       coast_timeout
);

  localparam int AidDepth = 256;
  localparam int DataW = 32;
  localparam int ByteW = 8;
  localparam int Bytes = DataW / ByteW;
  localparam int WordW = REG_ADDR_W - 1;
  localparam int ChanWordW = 4;
  localparam int CtlW = 2;
  localparam int ThresholdW = 16;
  localparam int SpThresholdW = ThresholdW - 1;
  localparam logic [WordW-1:0] WordSettle = WordW'(0);
  localparam logic [WordW-1:0] WordFlock = WordW'(1);
  localparam logic [WordW-1:0] WordCoast = WordW'(2);
  localparam logic [WordW-1:0] WordSidepeak = WordW'(3);
  localparam logic [WordW-1:0] WordAidLimit = WordW'(4);
  localparam logic [WordW-1:0] WordEvents = WordW'(5);
  localparam logic [ChanWordW-1:0] ChanAidRate = ChanWordW'(0);
  localparam logic [ChanWordW-1:0] ChanAidCtl = ChanWordW'(1);
  localparam logic [ChanWordW-1:0] ChanStatus = ChanWordW'(2);

  // reset values
  localparam logic [ThresholdW-1:0] SettleThresholdReset = ThresholdW'('h0800);
  localparam logic [LOOP_COUNT_W-1:0] SettleDumpsReset = LOOP_COUNT_W'(16);
  localparam logic [ThresholdW-1:0] FlockThresholdReset = ThresholdW'('h0200);
  localparam logic [LOOP_COUNT_W-1:0] FlockDumpsReset = LOOP_COUNT_W'(8);
  localparam logic [LOOP_COUNT_W-1:0] CoastTimeoutReset = LOOP_COUNT_W'(1000);
  localparam logic [LOOP_COUNT_W-1:0] PllGraceReset = LOOP_COUNT_W'(20);
  localparam logic [SP_EVENTS_W-1:0] SpLimitReset = SP_EVENTS_W'(3);

  // register word layouts
  typedef struct packed {
    logic                              reserved_high;
    logic [SpThresholdW-1:0]           threshold;
    logic [ThresholdW-SP_EVENTS_W-1:0] reserved_low;
    logic [SP_EVENTS_W-1:0]            limit;
  } sidepeak_word_t;

  typedef struct packed {
    logic [LOOP_COUNT_W-1:0] count;
    logic [SP_STEPS_W-1:0]   sp_steps;
    logic [SP_EVENTS_W-1:0]  sp_events;
    logic                    aid_on;
    loop_mode_t              mode;
  } status_word_t;

  typedef struct packed {
    logic [DataW-CtlW-1:0] reserved;
    logic                  monitor;
    logic                  aid_valid;
  } ctl_word_t;

  typedef enum logic [3:0] {
    REG_SETTLE,
    REG_FLOCK,
    REG_COAST,
    REG_SIDEPEAK,
    REG_AID_LIMIT,
    REG_EVENTS,
    REG_AID_RATE,
    REG_AID_CTL,
    REG_STATUS,
    REG_NONE
  } reg_name_t;

  // byte merge
  function automatic logic [DataW-1:0] merge(
      input logic [DataW-1:0] old, input logic [DataW-1:0] data, input logic [Bytes-1:0] strobe);
    logic [DataW-1:0] result;
    for (int lane = 0; lane < Bytes; lane++) begin
      result[ByteW*lane+:ByteW] = strobe[lane] ? data[ByteW*lane+:ByteW] : old[ByteW*lane+:ByteW];
    end
    return result;
  endfunction

  function automatic logic [LOOP_COUNT_W-1:0] count_up(input logic [LOOP_COUNT_W-1:0] value,
                                                       input logic event_in);
    return event_in && value != '1 ? value + 1'b1 : value;
  endfunction

  // decode
  reg_name_t name;
  logic [CH_W-1:0] req_ch;
  logic [ChanWordW-1:0] chan_word;

  assign req_ch = regs.req_addr[ChanWordW+:CH_W];
  assign chan_word = regs.req_addr[ChanWordW-1:0];

  always_comb begin
    name = REG_NONE;
    if (!regs.req_addr[REG_ADDR_W-1]) begin
      unique case (regs.req_addr[WordW-1:0])
        WordSettle: name = REG_SETTLE;
        WordFlock: name = REG_FLOCK;
        WordCoast: name = REG_COAST;
        WordSidepeak: name = REG_SIDEPEAK;
        WordAidLimit: name = REG_AID_LIMIT;
        WordEvents: name = REG_EVENTS;
        default: ;
      endcase
    end else if (regs.req_addr[WordW-1:ChanWordW+CH_W] == '0) begin
      unique case (chan_word)
        ChanAidRate: name = REG_AID_RATE;
        ChanAidCtl: name = REG_AID_CTL;
        ChanStatus: name = REG_STATUS;
        default: ;
      endcase
    end
  end

  // access control
  logic rmw_q;
  logic take;
  logic full_strobe;
  logic write_rate;
  logic rmw_start;

  assign full_strobe = &regs.req_wstrb;
  assign regs.req_ready = rst_n && !rmw_q && !loop_take
      && (name != REG_STATUS || regs.req_write || state_free);
  assign take = regs.req_valid && regs.req_ready;
  assign write_rate = take && regs.req_write && name == REG_AID_RATE;
  assign rmw_start = write_rate && !full_strobe;
  assign rmw_busy = rmw_q;
  assign status_read = take && !regs.req_write && name == REG_STATUS;
  assign status_ch = req_ch;

  // global registers
  loop_limits_t limits_q;
  logic [LOOP_COUNT_W-1:0] sp_total_q;
  logic [LOOP_COUNT_W-1:0] coast_total_q;
  logic [DataW-1:0] global_value;
  sidepeak_word_t sidepeak_word;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of a written word
  sidepeak_word_t sidepeak_next;
  // verilator lint_on UNUSEDSIGNAL

  assign sidepeak_word = '{
          reserved_high: 1'b0,
          threshold: limits_q.sp_threshold,
          reserved_low: '0,
          limit: limits_q.sp_limit
      };

  always_comb begin
    unique case (name)
      REG_SETTLE: global_value = {limits_q.settle_dumps, limits_q.settle_threshold};
      REG_FLOCK: global_value = {limits_q.flock_dumps, limits_q.flock_threshold};
      REG_COAST: global_value = {limits_q.pll_grace, limits_q.coast_timeout};
      REG_SIDEPEAK: global_value = sidepeak_word;
      REG_AID_LIMIT: global_value = limits_q.aid_limit;
      REG_EVENTS: global_value = {coast_total_q, sp_total_q};
      default: global_value = '0;
    endcase
  end

  logic [DataW-1:0] global_next;

  assign global_next   = merge(global_value, regs.req_wdata, regs.req_wstrb);
  assign sidepeak_next = global_next;

  logic write_global;
  logic clear_events;

  assign write_global = take && regs.req_write;
  assign clear_events = write_global && name == REG_EVENTS && regs.req_wstrb != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limits_q.settle_threshold <= SettleThresholdReset;
      limits_q.settle_dumps <= SettleDumpsReset;
      limits_q.flock_threshold <= FlockThresholdReset;
      limits_q.flock_dumps <= FlockDumpsReset;
      limits_q.coast_timeout <= CoastTimeoutReset;
      limits_q.pll_grace <= PllGraceReset;
      limits_q.sp_limit <= SpLimitReset;
      limits_q.sp_threshold <= '0;
      limits_q.aid_limit <= '1;
    end else if (write_global) begin
      unique case (name)
        REG_SETTLE: {limits_q.settle_dumps, limits_q.settle_threshold} <= global_next;
        REG_FLOCK: {limits_q.flock_dumps, limits_q.flock_threshold} <= global_next;
        REG_COAST: {limits_q.pll_grace, limits_q.coast_timeout} <= global_next;
        REG_SIDEPEAK: begin
          limits_q.sp_limit <= sidepeak_next.limit;
          limits_q.sp_threshold <= sidepeak_next.threshold;
        end
        REG_AID_LIMIT: limits_q.aid_limit <= global_next;
        default: ;
      endcase
    end
  end

  assign limits = limits_q;

  // event counters: a clear and an event in the same cycle leave a count of one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sp_total_q <= '0;
      coast_total_q <= '0;
    end else begin
      sp_total_q <= count_up(clear_events ? '0 : sp_total_q, sp_step);
      coast_total_q <= count_up(clear_events ? '0 : coast_total_q, coast_timeout);
    end
  end

  // aiding control
  logic [MAX_CHANNELS-1:0] aid_valid_q;
  logic [MAX_CHANNELS-1:0] monitor_q;
  logic [MAX_CHANNELS-1:0] rate_written_q;
  ctl_word_t ctl_word;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of a written word
  ctl_word_t ctl_next;
  // verilator lint_on UNUSEDSIGNAL

  assign ctl_word = '{reserved: '0, monitor: monitor_q[req_ch], aid_valid: aid_valid_q[req_ch]};
  assign ctl_next = regs.req_wstrb[0] ? ctl_word_t'(regs.req_wdata) : ctl_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aid_valid_q <= '0;
      monitor_q <= '0;
      rate_written_q <= '0;
    end else begin
      if (take && regs.req_write && name == REG_AID_CTL) begin
        aid_valid_q[req_ch] <= ctl_next.aid_valid;
        monitor_q[req_ch]   <= ctl_next.monitor;
      end
      if (write_rate) rate_written_q[req_ch] <= 1'b1;
    end
  end

  assign loop_aid_valid = aid_valid_q[loop_ch];
  assign loop_monitor   = monitor_q[loop_ch];

  // aiding rate RAM
  logic aid_en;
  logic aid_we;
  logic [$clog2(AidDepth)-1:0] aid_addr;
  logic [RATE_W-1:0] aid_wdata;
  logic [RATE_W-1:0] aid_rdata;
  logic [CH_W-1:0] rmw_ch_q;
  logic [DataW-1:0] rmw_data_q;
  logic [Bytes-1:0] rmw_strobe_q;
  logic rate_seen_q;
  logic [RATE_W-1:0] rate_old;

  assign rate_old = rate_seen_q ? aid_rdata : '0;

  always_comb begin
    aid_en = 1'b0;
    aid_we = 1'b0;
    aid_addr = {1'b0, loop_ch};
    aid_wdata = regs.req_wdata;
    if (rmw_q) begin
      aid_en = 1'b1;
      aid_we = 1'b1;
      aid_addr = {1'b0, rmw_ch_q};
      aid_wdata = merge(rate_old, rmw_data_q, rmw_strobe_q);
    end else if (loop_take) begin
      aid_en = 1'b1;
    end else if (take && name == REG_AID_RATE) begin
      aid_en   = 1'b1;
      aid_we   = regs.req_write && full_strobe;
      aid_addr = {1'b0, req_ch};
    end
  end

  rb_ram_sp #(
      .DEPTH(AidDepth),
      .WIDTH(RATE_W)
  ) u_aid_rate (
      .clk  (clk),
      .en   (aid_en),
      .we   (aid_we),
      .addr (aid_addr),
      .wdata(aid_wdata),
      .rdata(aid_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rmw_q <= 1'b0;
    end else begin
      rmw_q <= rmw_start;
    end
    if (rmw_start) begin
      rmw_ch_q <= req_ch;
      rmw_data_q <= regs.req_wdata;
      rmw_strobe_q <= regs.req_wstrb;
    end
    if (loop_take) rate_seen_q <= rate_written_q[loop_ch];
    else if (take && name == REG_AID_RATE) rate_seen_q <= rate_written_q[req_ch];
  end

  assign loop_aid_rate = rate_old;

  // answers
  typedef enum logic [1:0] {
    FROM_VALUE,
    FROM_RATE,
    FROM_STATUS
  } source_t;

  logic resp_valid_q;
  logic resp_err_q;
  source_t source_q;
  logic [DataW-1:0] value_q;
  logic started_q;
  status_word_t status_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= (take && !rmw_start) || rmw_q;
    end
    if (take) begin
      resp_err_q <= name == REG_NONE || (regs.req_write && name == REG_STATUS);
      source_q   <= FROM_VALUE;
      if (!regs.req_write && name == REG_AID_RATE) source_q <= FROM_RATE;
      if (!regs.req_write && name == REG_STATUS) source_q <= FROM_STATUS;
      value_q <= '0;
      if (name == REG_AID_CTL) value_q <= ctl_word;
      else if (name != REG_AID_RATE && name != REG_STATUS) value_q <= global_value;
      started_q <= status_started;
    end
  end

  always_comb begin
    status_value = '0;
    if (started_q) begin
      status_value = '{
          count: status_data.count,
          sp_steps: status_data.sp_steps,
          sp_events: status_data.sp_events,
          aid_on: status_data.aid_on,
          mode: status_data.mode
      };
    end
  end

  assign regs.resp_valid = resp_valid_q && rst_n;
  assign regs.resp_err   = resp_err_q;

  always_comb begin
    unique case (source_q)
      FROM_RATE: regs.resp_rdata = rate_old;
      FROM_STATUS: regs.resp_rdata = status_value;
      default: regs.resp_rdata = value_q;
    endcase
  end

endmodule
