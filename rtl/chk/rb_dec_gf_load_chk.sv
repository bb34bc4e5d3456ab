module rb_dec_gf_load_chk
  import rb_dec_pkg::*;
#(
    localparam int unsigned CountWidth = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  pending,
    input logic [CountWidth-1:0] pending_count,
    input logic [CountWidth-1:0] kept,
    input logic [CountWidth-1:0] count,
    input logic                  symbol_ready,
    input logic                  write_valid,
    input logic [  GF_COL_W-1:0] write_column,
    input logic                  done
);

  localparam int unsigned WindowValues = 16;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the window never overflows, and a column leaves only with six values held
  a_window_room :
  assert property (pending |-> 32'(kept) + 32'(pending_count) <= WindowValues);
  a_window_count :
  assert property (32'(count) <= WindowValues);
  a_symbol_ready :
  assert property (!start |-> symbol_ready == (32'(count) >= GF_BITS));

  // every posterior word once, in order
  a_column_order :
  assert property (write_valid ##1 write_valid |-> write_column == $past(write_column) + 1'b1);
  a_load_done :
  assert property (done |-> write_valid && &write_column);

endmodule
