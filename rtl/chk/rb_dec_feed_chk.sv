module rb_dec_feed_chk
  import rb_dec_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               mem_rd_valid,
    input logic                               mem_rd_ready,
    input logic [        DEC_WORD_ADDR_W-1:0] mem_rd_addr,
    input logic                               mem_rd_data_valid,
    input logic [$clog2(OUTSTANDING + 1)-1:0] count,
    input logic                               idle,
    input logic                               start,
    input logic                               abort
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // symbol memory reads, withdrawn only by an abandoned copy
  a_read_held :
  assert property (mem_rd_valid && !mem_rd_ready && !abort |=> mem_rd_valid && $stable(
      mem_rd_addr
  ));
  a_read_known :
  assert property (!$isunknown(mem_rd_valid) && (!mem_rd_valid || !$isunknown(mem_rd_addr)));

  // reads in flight
  a_lanes_no_overflow :
  assert property (count <= ($clog2(OUTSTANDING + 1))'(OUTSTANDING));
  a_lanes_no_underflow :
  assert property (mem_rd_data_valid |-> count != '0);
  a_start_idle :
  assert property (start |-> idle);
  a_idle_quiet :
  assert property (idle |-> !mem_rd_valid && count == '0);

endmodule
