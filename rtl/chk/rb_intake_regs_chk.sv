module rb_intake_regs_chk
  import rb_pkg::*;
#(
    parameter int unsigned COPY_W  = 816,
    parameter int unsigned COUNT_W = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  hold,
    input logic [    COPY_W-1:0] copy,
    input logic [   COUNT_W-1:0] count,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic                  resp_valid,
    input logic                  resp_err,
    input logic [REG_DATA_W-1:0] resp_rdata
);

  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_ready)
  else $error("intake: register port ready during core reset");

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> resp_valid == $past(
      req_valid && req_ready
  ))
  else $error("intake: register answer not exactly one cycle after its request");

  a_error_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid && resp_err |-> resp_rdata == '0)
  else $error("intake: register error answer carries data");

  // the status copy and its count stand still while held
  a_hold_freezes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      hold
  ) |-> $stable(
      copy
  ) && $stable(
      count
  ))
  else $error("intake: status copy changed while held");

endmodule
