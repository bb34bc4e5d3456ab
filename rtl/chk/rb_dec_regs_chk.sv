module rb_dec_regs_chk
  import rb_pkg::*;
  import rb_dec_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           req_valid,
    input logic                           req_ready,
    input logic                           resp_valid,
    input logic                           commit_valid,
    input logic                           irq_cfg_error,
    input logic                           code_req_valid,
    input logic                           code_req_ready,
    input logic                           code_req_write,
    input logic [    DEC_CODE_ADDR_W-1:0] code_req_addr,
    input logic [DEC_COEF_W+LDPC_COL_W:0] code_req_wdata,
    input logic                           code_resp_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one access at a time, one answer each
  logic busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) busy_q <= 1'b0;
    else if (req_valid && req_ready) busy_q <= 1'b1;
    else if (resp_valid) busy_q <= 1'b0;
  end

  a_answer_after_request :
  assert property (resp_valid |-> busy_q);
  a_no_request_while_busy :
  assert property (busy_q && !resp_valid |-> !req_ready);

  // code memory port: held until granted, one answer per grant
  logic code_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) code_wait_q <= 1'b0;
    else if (code_req_valid && code_req_ready) code_wait_q <= 1'b1;
    else if (code_resp_valid) code_wait_q <= 1'b0;
  end

  a_code_hold :
  assert property (code_req_valid && !code_req_ready |=> code_req_valid && $stable(
      code_req_write
  ) && $stable(
      code_req_addr
  ) && $stable(
      code_req_wdata
  ));
  a_code_one_outstanding :
  assert property (code_wait_q |-> !code_req_valid);
  a_code_answer_granted :
  assert property (code_resp_valid |-> code_wait_q);
  a_code_only_in_access :
  assert property (code_req_valid |-> busy_q);

  // a stream write is applied or refused with its answer
  a_commit_or_refusal :
  assert property (!(commit_valid && irq_cfg_error));
  a_commit_with_answer :
  assert property (commit_valid || irq_cfg_error |-> busy_q && resp_valid);

endmodule
