module rb_dec_gf_conv_chk
  import rb_dec_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               load_x,
    input logic               load_y,
    input logic               chain,
    input logic               start,
    input logic               issuing,
    input logic [GF_BITS-1:0] step,
    input logic               done
);

  localparam int unsigned PassCycles = GF_SIZE + 2;
  localparam logic [GF_BITS-1:0] StepLast = GF_BITS'(GF_ORDER);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // operands change only once the walk no longer needs them
  a_start_free :
  assert property (start |-> !issuing || step == StepLast);
  a_load_x_free :
  assert property (load_x |-> !issuing || step >= StepLast - 1'b1);
  a_load_y_free :
  assert property (load_y || chain |-> !issuing || step == StepLast);
  a_x_before_start :
  assert property (!(load_x && start));
  a_one_y_source :
  assert property (!(load_y && chain));

  // one result a walk, at a fixed distance. The antecedents take the sampled reset, because a
  // start seen at the edge that ends a reset was cleared by it.
  a_done_after_start :
  assert property (rst_n && start |-> ##PassCycles done);
  a_done_pulse :
  assert property (done |=> !done);

endmodule
