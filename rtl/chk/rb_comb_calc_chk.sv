module rb_comb_calc_chk
  import rb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   read_valid,
    input logic                   write_valid,
    input logic                   ram_en,
    input logic                   ram_we,
    input logic [  CN0_AVG_W-1:0] cn0_avg_log2,
    input logic [CN0_BLOCK_W-1:0] cn0_dumps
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

  // a C/N0 block holds between one and 2^n dumps, with n in its range
  a_cn0_block_setting :
  assert property (write_valid |->
      cn0_avg_log2 >= CN0_AVG_W'(CN0_AVG_MIN) && cn0_avg_log2 <= CN0_AVG_W'(CN0_AVG_MAX));
  a_cn0_block_dumps :
  assert property (write_valid |-> cn0_dumps != '0 && cn0_dumps <= CN0_BLOCK_W'(1) << cn0_avg_log2);

endmodule
