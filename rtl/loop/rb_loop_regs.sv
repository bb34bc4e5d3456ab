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
    // status reads from the loop state RAM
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
  localparam logic [14:0] WordSettle = 15'h0;
  localparam logic [14:0] WordFlock = 15'h1;
  localparam logic [14:0] WordCoast = 15'h2;
  localparam logic [14:0] WordSidepeak = 15'h3;
  localparam logic [14:0] WordAidLimit = 15'h4;
  localparam logic [14:0] WordEvents = 15'h5;
  localparam logic [3:0] ChanAidRate = 4'h0;
  localparam logic [3:0] ChanAidCtl = 4'h1;
  localparam logic [3:0] ChanStatus = 4'h2;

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

  // byte merge under the write strobes
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  function automatic logic [15:0] count_up(input logic [15:0] value, input logic event_in);
    return event_in && value != 16'hffff ? value + 16'd1 : value;
  endfunction

  // decode
  reg_name_t name;
  logic [CH_W-1:0] req_ch;
  logic [3:0] chan_word;

  assign req_ch = regs.req_addr[4+:CH_W];
  assign chan_word = regs.req_addr[3:0];

  always_comb begin
    name = REG_NONE;
    if (!regs.req_addr[REG_ADDR_W-1]) begin
      unique case (regs.req_addr[14:0])
        WordSettle: name = REG_SETTLE;
        WordFlock: name = REG_FLOCK;
        WordCoast: name = REG_COAST;
        WordSidepeak: name = REG_SIDEPEAK;
        WordAidLimit: name = REG_AID_LIMIT;
        WordEvents: name = REG_EVENTS;
        default: ;
      endcase
    end else if (regs.req_addr[14:4+CH_W] == '0) begin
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

  assign full_strobe = regs.req_wstrb == 4'hf;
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
  logic [15:0] sp_total_q;
  logic [15:0] coast_total_q;
  logic [31:0] global_value;

  always_comb begin
    unique case (name)
      REG_SETTLE: global_value = {limits_q.settle_dumps, limits_q.settle_threshold};
      REG_FLOCK: global_value = {limits_q.flock_dumps, limits_q.flock_threshold};
      REG_COAST: global_value = {limits_q.pll_grace, limits_q.coast_timeout};
      REG_SIDEPEAK: global_value = {1'b0, limits_q.sp_threshold, 12'd0, limits_q.sp_limit};
      REG_AID_LIMIT: global_value = limits_q.aid_limit;
      REG_EVENTS: global_value = {coast_total_q, sp_total_q};
      default: global_value = '0;
    endcase
  end

  logic [31:0] global_next;

  assign global_next = merge(global_value, regs.req_wdata, regs.req_wstrb);

  logic write_global;
  logic clear_events;

  assign write_global = take && regs.req_write;
  assign clear_events = write_global && name == REG_EVENTS && regs.req_wstrb != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limits_q.settle_threshold <= 16'h0800;
      limits_q.settle_dumps <= 16'd16;
      limits_q.flock_threshold <= 16'h0200;
      limits_q.flock_dumps <= 16'd8;
      limits_q.coast_timeout <= 16'd1000;
      limits_q.pll_grace <= 16'd20;
      limits_q.sp_limit <= 4'd3;
      limits_q.sp_threshold <= '0;
      limits_q.aid_limit <= 32'hffff_ffff;
    end else if (write_global) begin
      unique case (name)
        REG_SETTLE: {limits_q.settle_dumps, limits_q.settle_threshold} <= global_next;
        REG_FLOCK: {limits_q.flock_dumps, limits_q.flock_threshold} <= global_next;
        REG_COAST: {limits_q.pll_grace, limits_q.coast_timeout} <= global_next;
        REG_SIDEPEAK: begin
          limits_q.sp_limit <= global_next[3:0];
          limits_q.sp_threshold <= global_next[30:16];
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
      sp_total_q <= count_up(clear_events ? 16'd0 : sp_total_q, sp_step);
      coast_total_q <= count_up(clear_events ? 16'd0 : coast_total_q, coast_timeout);
    end
  end

  // aiding control
  logic [MAX_CHANNELS-1:0] aid_valid_q;
  logic [MAX_CHANNELS-1:0] monitor_q;
  logic [MAX_CHANNELS-1:0] rate_written_q;
  logic [1:0] ctl_next;

  assign ctl_next = regs.req_wstrb[0] ? regs.req_wdata[1:0] : {monitor_q[req_ch], aid_valid_q[req_ch]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aid_valid_q <= '0;
      monitor_q <= '0;
      rate_written_q <= '0;
    end else begin
      if (take && regs.req_write && name == REG_AID_CTL) begin
        aid_valid_q[req_ch] <= ctl_next[0];
        monitor_q[req_ch]   <= ctl_next[1];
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
  logic [31:0] aid_wdata;
  logic [31:0] aid_rdata;
  logic [CH_W-1:0] rmw_ch_q;
  logic [31:0] rmw_data_q;
  logic [3:0] rmw_strobe_q;
  logic rate_seen_q;
  logic [31:0] rate_old;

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
      .WIDTH(32)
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
  logic [31:0] value_q;
  logic started_q;
  logic [31:0] status_value;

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
      if (name == REG_AID_CTL) value_q <= {30'd0, monitor_q[req_ch], aid_valid_q[req_ch]};
      else if (name != REG_AID_RATE && name != REG_STATUS) value_q <= global_value;
      started_q <= status_started;
    end
  end

  always_comb begin
    status_value = '0;
    if (started_q) begin
      status_value[2:0] = status_data.mode;
      status_value[3] = status_data.aid_on;
      status_value[7:4] = status_data.sp_events;
      status_value[15:8] = status_data.sp_steps;
      status_value[31:16] = status_data.count;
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
