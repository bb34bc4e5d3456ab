module rb_lib_ram_sp_chk #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  a_enable_known :
  assert property (@(posedge clk) !$isunknown(en));

  a_controls_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));

  a_address_in_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH);

  c_write :
  cover property (@(posedge clk) en && we);

  c_read :
  cover property (@(posedge clk) en && !we);

endmodule
