module rb_cover_meas
  import rb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   out_fire,
    input logic                   out_wrap,
    input logic [    EPOCH_W-1:0] out_epoch_count,
    input logic [ CHIP_IDX_W-1:0] out_code_idx,
    input logic [CHIP_FRAC_W-1:0] out_code_frac,
    input logic [     RATE_W-1:0] out_code_rate
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The instant lies on a member's integration boundary when its code wrapped
  // into epoch 0 less than one sample's code advance before it.
  logic on_boundary;

  assign on_boundary = out_wrap && out_epoch_count == '0 && out_code_idx == '0
      && out_code_frac < out_code_rate;

  c_epoch_on_dump :
  cover property (out_fire && on_boundary);
  c_epoch_after_wrap :
  cover property (out_fire && out_wrap && !on_boundary);

endmodule
