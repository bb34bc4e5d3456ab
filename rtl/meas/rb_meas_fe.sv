module rb_meas_fe
  import rb_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [TICK_W-1:0] tick,
    input  logic              time_mark,
    output logic              pps_out,

    // PPS configuration from the core
    input logic                  cfg_valid,
    input logic                  cfg_enable,
    input logic [PPS_TIME_W-1:0] cfg_period,
    input logic [PPS_TIME_W-1:0] cfg_width,
    input logic [    TICK_W-1:0] cfg_offset,

    // time to the core
    input  logic              tick_ready,
    output logic              tick_fresh,
    output logic [TICK_W-1:0] tick_value,

    // time-mark captures to the core
    output logic                   mark_valid,
    input  logic                   mark_ready,
    output logic [     TICK_W-1:0] mark_stamp,
    output logic [MARK_LOST_W-1:0] mark_lost
);

  // time to the core
  always_ff @(posedge clk) begin
    if (!rst_n) tick_fresh <= 1'b1;
    else if (tick_ready) tick_fresh <= 1'b0;
  end

  assign tick_value = tick;

  // pulse per second
  logic                  enable_q;
  logic [PPS_TIME_W-1:0] period_q;
  logic [PPS_TIME_W-1:0] width_q;
  logic [    TICK_W-1:0] next_q;
  logic [PPS_TIME_W-1:0] remain_q;
  logic                  pps_q;
  logic                  edge_hit;
  logic                  edge_missed;

  assign edge_hit    = enable_q && tick == next_q;
  assign edge_missed = enable_q && tick > next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      period_q <= '0;
      width_q  <= '0;
      next_q   <= '0;
      remain_q <= '0;
      pps_q    <= 1'b0;
    end else if (cfg_valid) begin
      enable_q <= cfg_enable;
      period_q <= cfg_period;
      width_q  <= cfg_width;
      next_q   <= cfg_offset;
      if (!cfg_enable) begin
        remain_q <= '0;
        pps_q    <= 1'b0;
      end else begin
        remain_q <= remain_q == '0 ? '0 : remain_q - PPS_TIME_W'(1);
        pps_q    <= remain_q > PPS_TIME_W'(1);
      end
    end else begin
      if (edge_hit || edge_missed) next_q <= next_q + TICK_W'(period_q);
      if (edge_hit) begin
        remain_q <= width_q;
        pps_q    <= width_q != '0;
      end else begin
        remain_q <= remain_q == '0 ? '0 : remain_q - PPS_TIME_W'(1);
        pps_q    <= remain_q > PPS_TIME_W'(1);
      end
    end
  end

  assign pps_out = pps_q;

  // time mark
  logic mark_sync;
  logic mark_prev_q;
  logic mark_rise;
  logic mark_take;
  logic mark_held_q;
  logic [MARK_LOST_W-1:0] lost_q;

  rb_sync_bit #(
      .STAGES(2)
  ) u_mark_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (time_mark),
      .q    (mark_sync)
  );

  assign mark_rise = mark_sync && !mark_prev_q;
  assign mark_take = mark_held_q && mark_ready;

  // the second stage shows the mark one tick after the first stage sampled it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_prev_q <= 1'b0;
      mark_held_q <= 1'b0;
      lost_q      <= '0;
      mark_lost   <= '0;
      mark_stamp  <= '0;
    end else begin
      mark_prev_q <= mark_sync;
      if (mark_rise && (!mark_held_q || mark_take)) begin
        mark_held_q <= 1'b1;
        mark_stamp  <= tick - TICK_W'(1);
        mark_lost   <= lost_q;
        lost_q      <= '0;
      end else begin
        if (mark_take) mark_held_q <= 1'b0;
        if (mark_rise && lost_q != '1) lost_q <= lost_q + MARK_LOST_W'(1);
      end
    end
  end

  assign mark_valid = mark_held_q;

endmodule
