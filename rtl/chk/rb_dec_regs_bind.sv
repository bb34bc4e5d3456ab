bind rb_dec_regs rb_dec_regs_chk u_dec_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (regs.req_valid),
    .req_ready      (regs.req_ready),
    .resp_valid     (regs.resp_valid),
    .commit_valid   (commit_valid),
    .irq_cfg_error  (irq_cfg_error),
    .code_req_valid (code_req_valid),
    .code_req_ready (code_req_ready),
    .code_req_write (code_req_write),
    .code_req_addr  (code_req_addr),
    .code_req_wdata (code_req_wdata),
    .code_resp_valid(code_resp_valid)
);
