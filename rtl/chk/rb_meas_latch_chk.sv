module rb_meas_latch_chk
  import rb_pkg::*;
#(
    parameter int unsigned DEPTH_LOG2 = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                capture_valid,
    input logic                capture_room,
    input logic [DEPTH_LOG2:0] count,
    input logic                push,
    input logic                pop,
    input logic                out_valid,
    input logic                out_ready,
    input logic [    CH_W-1:0] out_ch
);

  // capture queue
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count <= (DEPTH_LOG2 + 1)'(1 << DEPTH_LOG2));

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid |-> capture_room && push);

  a_pop_stored :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  // results held until taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_ch
  ));

endmodule
