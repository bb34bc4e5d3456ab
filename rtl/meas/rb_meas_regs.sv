module rb_meas_regs
  import rb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rb_reg_if.unit regs,

    // time from the front end
    input  logic              tick_valid,
    input  logic              tick_fresh,
    input  logic [TICK_W-1:0] tick_value,
    output logic              time_valid,
    output logic [TICK_W-1:0] known_tick,

    // time-mark captures
    input  logic                     mark_valid,
    input  logic [       TICK_W-1:0] mark_stamp,
    input  logic [  MARK_LOST_W-1:0] mark_lost,
    output logic                     irq_time_mark,
    output logic                     mark_record_valid,
    input  logic                     mark_record_ready,
    output logic [       TICK_W-1:0] mark_record_stamp,
    output logic [EVENT_COUNT_W-1:0] mark_record_count,
    output logic [EVENT_COUNT_W-1:0] mark_record_lost,
    output logic                     mark_record_lost_flag,

    // PPS configuration
    output logic                  pps_valid,
    input  logic                  pps_ready,
    output logic                  pps_enable,
    output logic [PPS_TIME_W-1:0] pps_period,
    output logic [PPS_TIME_W-1:0] pps_width,
    output logic [    TICK_W-1:0] pps_offset,

    // epoch controls and status
    output logic                     periodic,
    output logic                     command,
    output logic [ MEAS_BOUND_W-1:0] bound,
    output logic [       TICK_W-1:0] next_instant,
    output logic                     next_changed,
    input  logic                     next_advance,
    input  logic                     epoch_open,
    input  logic [ MEAS_EPOCH_W-1:0] epoch_count,
    input  logic [EVENT_COUNT_W-1:0] skip_count,
    input  logic [       TICK_W-1:0] last_instant
);

  localparam logic [TICK_LO_W-1:0] IntervalReset = TICK_LO_W'(81_840);
  localparam logic [MEAS_BOUND_W-1:0] BoundReset = MEAS_BOUND_W'('h0004_0000);
  localparam logic [PPS_TIME_W-1:0] PeriodReset = PPS_TIME_W'(81_840_000);
  localparam logic [PPS_TIME_W-1:0] WidthReset = PPS_TIME_W'(8_184_000);
  localparam int unsigned RegIndexW = 5;

  typedef enum logic [RegIndexW-1:0] {
    REG_CTRL          = 5'd0,
    REG_COMMAND       = 5'd1,
    REG_INTERVAL      = 5'd2,
    REG_BOUND         = 5'd3,
    REG_NEXT_LO       = 5'd4,
    REG_NEXT_HI       = 5'd5,
    REG_EPOCH_COUNT   = 5'd6,
    REG_SKIP_COUNT    = 5'd7,
    REG_STATUS        = 5'd8,
    REG_TIME_LO       = 5'd9,
    REG_TIME_HI       = 5'd10,
    REG_LAST_T_LO     = 5'd11,
    REG_LAST_T_HI     = 5'd12,
    REG_PPS_CTRL      = 5'd16,
    REG_PPS_PERIOD    = 5'd17,
    REG_PPS_WIDTH     = 5'd18,
    REG_PPS_OFFSET_LO = 5'd19,
    REG_PPS_OFFSET_HI = 5'd20,
    REG_MARK_LO       = 5'd24,
    REG_MARK_HI       = 5'd25,
    REG_MARK_COUNT    = 5'd26,
    REG_MARK_LOST     = 5'd27
  } reg_t;

  function automatic logic [REG_DATA_W-1:0] merge_bytes(logic [REG_DATA_W-1:0] old_value,
                                                        logic [REG_DATA_W-1:0] new_value,
                                                        logic [REG_STRB_W-1:0] strobe);
    logic [REG_DATA_W-1:0] result;
    for (int lane = 0; lane < REG_STRB_W; lane++) begin
      result[BYTE_W*lane+:BYTE_W] = strobe[lane] ? new_value[BYTE_W*lane+:BYTE_W] :
          old_value[BYTE_W*lane+:BYTE_W];
    end
    return result;
  endfunction

  function automatic logic mapped(logic [REG_ADDR_W-1:0] addr);
    logic known;
    known = 1'b0;
    if (addr <= REG_ADDR_W'(REG_LAST_T_HI)) known = 1'b1;
    if (addr >= REG_ADDR_W'(REG_PPS_CTRL) && addr <= REG_ADDR_W'(REG_PPS_OFFSET_HI)) known = 1'b1;
    if (addr >= REG_ADDR_W'(REG_MARK_LO) && addr <= REG_ADDR_W'(REG_MARK_LOST)) known = 1'b1;
    return known;
  endfunction

  // registers
  logic                     periodic_q;
  logic [    TICK_LO_W-1:0] interval_q;
  logic [ MEAS_BOUND_W-1:0] bound_q;
  logic [       TICK_W-1:0] next_q;
  logic [    TICK_LO_W-1:0] next_lo_hold_q;
  logic                     next_carry_q;
  logic                     pps_enable_q;
  logic [   PPS_TIME_W-1:0] pps_period_q;
  logic [   PPS_TIME_W-1:0] pps_width_q;
  logic [       TICK_W-1:0] pps_offset_q;
  logic                     pps_dirty_q;
  logic [    TICK_HI_W-1:0] time_hi_hold_q;
  logic [    TICK_HI_W-1:0] mark_hi_hold_q;
  logic [       TICK_W-1:0] mark_last_q;
  logic [EVENT_COUNT_W-1:0] mark_count_q;
  logic [EVENT_COUNT_W-1:0] mark_lost_q;
  logic                     command_q;
  logic                     next_changed_q;
  logic                     resp_valid_q;
  logic                     resp_err_q;
  logic [   REG_DATA_W-1:0] resp_rdata_q;
  logic                     take;
  logic                     write;
  reg_t                     addr;
  logic [   REG_DATA_W-1:0] wdata;
  logic [   REG_STRB_W-1:0] wstrb;
  logic [   REG_DATA_W-1:0] read_value;
  logic                     fe_restart;
  logic [      TICK_LO_W:0] next_sum;

  assign regs.req_ready = rst_n;
  assign take = regs.req_valid && rst_n;
  assign write = regs.req_write;
  assign addr = reg_t'(regs.req_addr[RegIndexW-1:0]);
  assign wdata = regs.req_wdata;
  assign wstrb = regs.req_wstrb;
  // the first time after a core reset is no restart: there is no earlier run to leave
  assign fe_restart = tick_valid && tick_fresh && time_valid;
  assign next_sum = {1'b0, next_q[TICK_LO_W-1:0]} + {1'b0, interval_q};

  always_comb begin
    case (addr)
      REG_CTRL: read_value = REG_DATA_W'(periodic_q);
      REG_INTERVAL: read_value = interval_q;
      REG_BOUND: read_value = bound_q;
      REG_NEXT_LO: read_value = next_q[TICK_LO_W-1:0];
      REG_NEXT_HI: read_value = next_q[TICK_W-1:TICK_LO_W];
      REG_EPOCH_COUNT: read_value = epoch_count;
      REG_SKIP_COUNT: read_value = skip_count;
      REG_STATUS: read_value = REG_DATA_W'({time_valid, epoch_open});
      REG_TIME_LO: read_value = known_tick[TICK_LO_W-1:0];
      REG_TIME_HI: read_value = time_hi_hold_q;
      REG_LAST_T_LO: read_value = last_instant[TICK_LO_W-1:0];
      REG_LAST_T_HI: read_value = last_instant[TICK_W-1:TICK_LO_W];
      REG_PPS_CTRL: read_value = REG_DATA_W'(pps_enable_q);
      REG_PPS_PERIOD: read_value = pps_period_q;
      REG_PPS_WIDTH: read_value = pps_width_q;
      REG_PPS_OFFSET_LO: read_value = pps_offset_q[TICK_LO_W-1:0];
      REG_PPS_OFFSET_HI: read_value = pps_offset_q[TICK_W-1:TICK_LO_W];
      REG_MARK_LO: read_value = mark_last_q[TICK_LO_W-1:0];
      REG_MARK_HI: read_value = mark_hi_hold_q;
      REG_MARK_COUNT: read_value = mark_count_q;
      REG_MARK_LOST: read_value = mark_lost_q;
      default: read_value = '0;
    endcase
  end

  // register accesses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q   <= 1'b0;
      resp_err_q     <= 1'b0;
      resp_rdata_q   <= '0;
      periodic_q     <= 1'b0;
      interval_q     <= IntervalReset;
      bound_q        <= BoundReset;
      next_q         <= '0;
      next_lo_hold_q <= '0;
      next_carry_q   <= 1'b0;
      pps_enable_q   <= 1'b0;
      pps_period_q   <= PeriodReset;
      pps_width_q    <= WidthReset;
      pps_offset_q   <= '0;
      pps_dirty_q    <= 1'b1;
      time_hi_hold_q <= '0;
      mark_hi_hold_q <= '0;
      command_q      <= 1'b0;
      next_changed_q <= 1'b0;
    end else begin
      resp_valid_q   <= take;
      resp_err_q     <= take && !mapped(regs.req_addr);
      resp_rdata_q   <= '0;
      command_q      <= 1'b0;
      next_changed_q <= 1'b0;

      // NEXT advances by INTERVAL over two cycles, low word first
      next_carry_q   <= 1'b0;
      if (next_advance) begin
        next_q[TICK_LO_W-1:0] <= next_sum[TICK_LO_W-1:0];
        next_carry_q <= next_sum[TICK_LO_W];
      end
      if (next_carry_q) next_q[TICK_W-1:TICK_LO_W] <= next_q[TICK_W-1:TICK_LO_W] + TICK_HI_W'(1);

      if (pps_valid && pps_ready) pps_dirty_q <= 1'b0;
      if (tick_valid && tick_fresh) pps_dirty_q <= 1'b1;
      if (fe_restart) periodic_q <= 1'b0;

      if (take && mapped(regs.req_addr)) begin
        if (!write) begin
          resp_rdata_q <= read_value;
          if (addr == REG_TIME_LO) time_hi_hold_q <= known_tick[TICK_W-1:TICK_LO_W];
          if (addr == REG_MARK_LO) mark_hi_hold_q <= mark_last_q[TICK_W-1:TICK_LO_W];
        end else begin
          case (addr)
            REG_CTRL: if (wstrb[0]) periodic_q <= wdata[0];
            REG_COMMAND: command_q <= 1'b1;
            REG_INTERVAL: interval_q <= merge_bytes(interval_q, wdata, wstrb);
            REG_BOUND: bound_q <= merge_bytes(bound_q, wdata, wstrb);
            REG_NEXT_LO: next_lo_hold_q <= merge_bytes(next_lo_hold_q, wdata, wstrb);
            REG_NEXT_HI: begin
              next_q <= {merge_bytes(next_q[TICK_W-1:TICK_LO_W], wdata, wstrb), next_lo_hold_q};
              next_carry_q <= 1'b0;
              next_changed_q <= 1'b1;
            end
            REG_PPS_CTRL: begin
              if (wstrb[0]) pps_enable_q <= wdata[0];
              pps_dirty_q <= 1'b1;
            end
            REG_PPS_PERIOD: pps_period_q <= merge_bytes(pps_period_q, wdata, wstrb);
            REG_PPS_WIDTH: pps_width_q <= merge_bytes(pps_width_q, wdata, wstrb);
            REG_PPS_OFFSET_LO: begin
              pps_offset_q[TICK_LO_W-1:0] <= merge_bytes(pps_offset_q[TICK_LO_W-1:0], wdata, wstrb);
            end
            REG_PPS_OFFSET_HI: begin
              pps_offset_q[TICK_W-1:TICK_LO_W] <=
                  merge_bytes(pps_offset_q[TICK_W-1:TICK_LO_W], wdata, wstrb);
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  assign regs.resp_valid = resp_valid_q;
  assign regs.resp_err   = resp_err_q;
  assign regs.resp_rdata = resp_rdata_q;

  // time from the front end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_valid <= 1'b0;
      known_tick <= '0;
    end else if (tick_valid) begin
      time_valid <= 1'b1;
      known_tick <= tick_value;
    end
  end

  // time-mark captures
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_last_q           <= '0;
      mark_count_q          <= '0;
      mark_lost_q           <= '0;
      irq_time_mark         <= 1'b0;
      mark_record_valid     <= 1'b0;
      mark_record_stamp     <= '0;
      mark_record_count     <= '0;
      mark_record_lost      <= '0;
      mark_record_lost_flag <= 1'b0;
    end else begin
      irq_time_mark <= mark_valid;
      if (mark_record_ready) mark_record_valid <= 1'b0;
      if (mark_valid) begin
        mark_last_q           <= mark_stamp;
        mark_count_q          <= mark_count_q + EVENT_COUNT_W'(1);
        mark_lost_q           <= mark_lost_q + EVENT_COUNT_W'(mark_lost);
        mark_record_valid     <= 1'b1;
        mark_record_stamp     <= mark_stamp;
        mark_record_count     <= mark_count_q;
        mark_record_lost      <= mark_lost_q + EVENT_COUNT_W'(mark_lost);
        mark_record_lost_flag <= mark_lost != '0;
      end
    end
  end

  assign pps_valid = pps_dirty_q;
  assign pps_enable = pps_enable_q;
  assign pps_period = pps_period_q;
  assign pps_width = pps_width_q;
  assign pps_offset = pps_offset_q;

  assign periodic = periodic_q;
  assign command = command_q;
  assign bound = bound_q;
  assign next_instant = next_q;
  assign next_changed = next_changed_q;

endmodule
