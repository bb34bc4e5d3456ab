module rb_dec_ldpc_code_chk
  import rb_dec_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       engine_want,
    input logic                       engine_read,
    input logic                       engine_stall,
    input logic                       code_req_valid,
    input logic                       code_req_ready,
    input logic                       code_req_write,
    input logic [DEC_CODE_ADDR_W-1:0] code_req_addr,
    input logic [               17:0] code_req_wdata,
    input logic                       code_resp_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // host port
  a_host_held :
  assert property (code_req_valid && !code_req_ready |=> code_req_valid && $stable(
      code_req_write
  ) && $stable(
      code_req_addr
  ) && $stable(
      code_req_wdata
  ));
  a_host_after_engine :
  assert property (code_req_ready |-> !engine_want);
  a_host_response :
  assert property (code_req_valid && code_req_ready |-> ##2 code_resp_valid);
  a_host_response_asked :
  assert property (code_resp_valid |-> $past(code_req_valid && code_req_ready, 2));
  a_host_not_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !code_req_ready);

  // engine port
  a_engine_stall_read :
  assert property (engine_stall |-> !engine_read);
  a_engine_read_wanted :
  assert property (engine_read |-> engine_want);

endmodule
