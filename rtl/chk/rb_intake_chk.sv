module rb_intake_chk
  import rb_pkg::*;
#(
    parameter int unsigned SEND_W   = 5,
    parameter int unsigned STATUS_W = 70
) (
    input logic fe_clk,
    input logic fe_rst_n,
    input logic core_clk,
    input logic core_rst_n,

    input logic [TICK_W-1:0] fe_tick,

    input logic   l1_w_valid,
    input logic   l1_w_ready,
    input group_t l1_w_group,
    input logic   e5_w_valid,
    input logic   e5_w_ready,
    input group_t e5_w_group,

    input logic                send_valid,
    input logic                send_ready,
    input logic [  SEND_W-1:0] send_word,
    input logic                status_valid,
    input logic                status_ready,
    input logic [STATUS_W-1:0] status_word,

    input logic   l1_out_valid,
    input logic   l1_out_ready,
    input group_t l1_out_group,
    input logic   e5_out_valid,
    input logic   e5_out_ready,
    input group_t e5_out_group
);

  logic [N_STREAMS-1:0] seen_q;
  logic [TICK_W-1:0] last_tick_q[N_STREAMS];

  // time base
  a_tick_from_zero :
  assert property (@(posedge fe_clk) !$past(fe_rst_n) && fe_rst_n |-> fe_tick == '0)
  else $error("intake: fe_tick is %0d in the first cycle after reset", fe_tick);

  a_tick_step :
  assert property (@(posedge fe_clk) $past(
      fe_rst_n
  ) && fe_rst_n |-> fe_tick == $past(
      fe_tick
  ) + TICK_W'(1))
  else $error("intake: fe_tick skipped");

  // FIFO write handshakes
  a_l1_write_held :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      l1_w_valid && !l1_w_ready |=> l1_w_valid && $stable(
      l1_w_group
  ))
  else $error("intake: L1 group dropped or changed while stalled");

  a_e5_write_held :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      e5_w_valid && !e5_w_ready |=> e5_w_valid && $stable(
      e5_w_group
  ))
  else $error("intake: E5 group dropped or changed while stalled");

  a_l1_write_stream :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      l1_w_valid |-> l1_w_group.stream == STREAM_L1)
  else $error("intake: L1 FIFO carries another stream");

  a_e5_write_stream :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      e5_w_valid |-> e5_w_group.stream != STREAM_L1)
  else $error("intake: E5 FIFO carries the L1 stream");

  // groups of a stream without restart follow their predecessor by at least a group
  always_ff @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      seen_q <= '0;
    end else begin
      if (l1_w_valid && l1_w_ready) begin
        seen_q[l1_w_group.stream] <= 1'b1;
        last_tick_q[l1_w_group.stream] <= l1_w_group.tick;
      end
      if (e5_w_valid && e5_w_ready) begin
        seen_q[e5_w_group.stream] <= 1'b1;
        last_tick_q[e5_w_group.stream] <= e5_w_group.tick;
      end
    end
  end

  a_l1_restart_first :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      l1_w_valid && l1_w_ready && !seen_q[l1_w_group.stream] |-> l1_w_group.restart)
  else $error("intake: first L1 group after reset without restart");

  a_e5_restart_first :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      e5_w_valid && e5_w_ready && !seen_q[e5_w_group.stream] |-> e5_w_group.restart)
  else $error("intake: first E5 group after reset without restart");

  a_l1_tick_order :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      l1_w_valid && l1_w_ready && !l1_w_group.restart && seen_q[l1_w_group.stream] |->
      l1_w_group.tick >= last_tick_q[l1_w_group.stream] + TICK_W'(GROUP_SAMPLES))
  else $error("intake: L1 group tick not after its predecessor");

  a_e5_tick_order :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      e5_w_valid && e5_w_ready && !e5_w_group.restart && seen_q[e5_w_group.stream] |->
      e5_w_group.tick >= last_tick_q[e5_w_group.stream] + TICK_W'(GROUP_SAMPLES))
  else $error("intake: E5 group tick not after its predecessor");

  // crossings hold their word while stalled
  a_send_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      send_valid && !send_ready |=> send_valid && $stable(
      send_word
  ))
  else $error("intake: configuration word changed while the crossing held it");

  a_status_held :
  assert property (@(posedge fe_clk) disable iff (!fe_rst_n)
      status_valid && !status_ready |=> status_valid && $stable(
      status_word
  ))
  else $error("intake: status word changed while the crossing held it");

  // core-side group outputs
  a_l1_out_closed :
  assert property (@(posedge core_clk) !core_rst_n |-> !l1_out_valid)
  else $error("intake: L1 group offered during core reset");

  a_e5_out_closed :
  assert property (@(posedge core_clk) !core_rst_n |-> !e5_out_valid)
  else $error("intake: E5 group offered during core reset");

  a_l1_out_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n || !fe_rst_n)
      l1_out_valid && !l1_out_ready |=> l1_out_valid && $stable(
      l1_out_group
  ))
  else $error("intake: L1 group output dropped or changed while stalled");

  a_e5_out_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n || !fe_rst_n)
      e5_out_valid && !e5_out_ready |=> e5_out_valid && $stable(
      e5_out_group
  ))
  else $error("intake: E5 group output dropped or changed while stalled");

endmodule
