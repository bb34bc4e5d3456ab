module rb_cover_loop_regs
  import rb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            loop_take,
    input logic [CH_W-1:0] loop_ch,
    input logic            rate_write,
    input logic            ctl_write,
    input logic [CH_W-1:0] write_ch
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // aiding write offered in the cycle the loop takes that channel's set
  c_aid_rate_meets_update :
  cover property (rate_write && loop_take && write_ch == loop_ch);
  c_aid_ctl_meets_update :
  cover property (ctl_write && loop_take && write_ch == loop_ch);

endmodule
