module rb_comb_calc_chk (
    input logic clk,
    input logic rst_n,
    input logic read_valid,
    input logic write_valid,
    input logic ram_en,
    input logic ram_we
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the state read of a new dump never meets the write of an older one
  a_state_port :
  assert property (!(read_valid && write_valid));
  a_state_read :
  assert property (read_valid |-> ram_en && !ram_we);
  a_state_write :
  assert property (write_valid |-> ram_en && ram_we);

endmodule
