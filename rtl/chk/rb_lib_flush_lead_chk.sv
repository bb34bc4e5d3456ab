module rb_lib_flush_lead_chk #(
    parameter int unsigned STATE_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               follow_up_n,
    input logic               ack_sync,
    input logic [STATE_W-1:0] state,
    input logic               open,
    input logic               clear
);

  localparam logic [STATE_W-1:0] LeadRequest = STATE_W'('b10);
  localparam logic [STATE_W-1:0] LeadClear = STATE_W'('b11);
  localparam logic [STATE_W-1:0] LeadRelease = STATE_W'('b01);
  localparam logic [STATE_W-1:0] LeadRun = STATE_W'('b00);

  // closed in reset, while the follower is held and outside run
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !open);

  a_closed_while_follower_held :
  assert property (@(posedge clk) !follow_up_n |-> !open);

  a_open_only_in_run :
  assert property (@(posedge clk) open |-> state == LeadRun);

  a_reset_requests :
  assert property (@(posedge clk) !rst_n |=> state == LeadRequest);

  a_follower_reset_requests :
  assert property (@(posedge clk) rst_n && !follow_up_n |=> state == LeadRequest);

  // each step waits for its condition
  a_clear_after_ack :
  assert property (@(posedge clk) rst_n && state == LeadRequest ##1 state == LeadClear |-> $past(
      ack_sync
  ) && $past(
      follow_up_n
  ));

  a_run_after_release :
  assert property (@(posedge clk) rst_n && state == LeadRelease ##1 state == LeadRun |-> $past(
      !ack_sync
  ));

  a_clear_only_on_ack :
  assert property (@(posedge clk) clear |-> state == LeadClear || (state == LeadRequest && ack_sync));

  c_round :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == LeadRequest ##[1:$] state == LeadClear ##1 state == LeadRelease
      ##[1:$] state == LeadRun);

endmodule
