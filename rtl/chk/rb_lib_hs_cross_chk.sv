module rb_lib_hs_cross_chk #(
    parameter int WIDTH = 32
) (
    input logic             sclk,
    input logic             srst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic             dclk,
    input logic             drst_n,
    input logic             d_valid,
    input logic             source_open,
    input logic             source_clear,
    input logic             dest_open,
    input logic             dest_clear,
    input logic             send_toggle_q,
    input logic             take_toggle_q,
    input logic             take_toggle_sync,
    input logic [WIDTH-1:0] hold_q
);

  // ports closed in reset and outside run
  a_source_closed_in_reset :
  assert property (@(posedge sclk) !srst_n |-> !s_ready);

  a_dest_quiet_in_reset :
  assert property (@(posedge dclk) !drst_n |-> !d_valid);

  a_source_ready_needs_open :
  assert property (@(posedge sclk) s_ready |-> source_open);

  // one word in flight
  a_busy_after_take :
  assert property (@(posedge sclk) s_valid && s_ready |=> !s_ready);

  a_hold_stable_in_flight :
  assert property (@(posedge sclk) disable iff (!srst_n) send_toggle_q != take_toggle_sync |=> $stable(
      hold_q
  ) || $past(
      source_clear
  ));

  a_single_pulse :
  assert property (@(posedge dclk) d_valid |=> !d_valid);

  // a toggle is emptied only while the far side is closed
  a_source_clears_alone :
  assert property (@(posedge sclk) source_clear && send_toggle_q |-> !dest_open);

  a_dest_clears_alone :
  assert property (@(posedge dclk) dest_clear && take_toggle_q |-> !source_open);

  c_delivery :
  cover property (@(posedge dclk) d_valid);

endmodule
