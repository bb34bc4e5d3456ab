module rb_lib_flush_follow_chk #(
    parameter int unsigned STATE_W = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               req_sync,
    input logic [STATE_W-1:0] state,
    input logic               open,
    input logic               clear
);

  localparam logic [STATE_W-1:0] FollowClosed = STATE_W'('b00);
  localparam logic [STATE_W-1:0] FollowAcknowledge = STATE_W'('b01);
  localparam logic [STATE_W-1:0] FollowRun = STATE_W'('b10);

  // closed in reset, on a request and outside run
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !open);

  a_closed_on_request :
  assert property (@(posedge clk) req_sync |-> !open);

  a_open_only_in_run :
  assert property (@(posedge clk) open |-> state == FollowRun);

  a_reset_closes :
  assert property (@(posedge clk) !rst_n |=> state == FollowClosed);

  a_clear_only_acknowledging :
  assert property (@(posedge clk) clear |-> state == FollowAcknowledge);

  // each step waits for its condition
  a_acknowledge_on_request :
  assert property (@(posedge clk) rst_n && state != FollowAcknowledge ##1
      state == FollowAcknowledge |-> $past(
      req_sync
  ));

  a_run_on_release :
  assert property (@(posedge clk) rst_n && state == FollowAcknowledge ##1 state == FollowRun
      |-> $past(
      !req_sync
  ));

  c_round :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == FollowAcknowledge ##[1:$] state == FollowRun);

endmodule
