bind rb_intake rb_intake_chk #(
    .SEND_W  (SendWidth - PathsCfgWidth),
    .STATUS_W(StatusWidth - PathsStatusWidth)
) u_intake_chk (
    .fe_clk(fe_clk),
    .fe_rst_n(fe_rst_n),
    .core_clk(core_clk),
    .core_rst_n(core_rst_n),
    .fe_tick(fe_tick),
    .l1_w_valid(l1_w_valid),
    .l1_w_ready(l1_w_ready),
    .l1_w_group(l1_w_group),
    .e5_w_valid(e5_w_valid),
    .e5_w_ready(e5_w_ready),
    .e5_w_group(e5_w_group),
    .send_valid(send_valid),
    .send_ready(send_ready),
    .send_word({send_tag, send_mode}),
    .status_valid(status_valid),
    .status_ready(status_ready),
    .status_word({status_open, status_tag, status_mode, status_l1_drops, status_e5_drops}),
    .l1_out_valid(l1_group.valid),
    .l1_out_ready(l1_group.ready),
    .l1_out_group(l1_group.group),
    .e5_out_valid(e5_group.valid),
    .e5_out_ready(e5_group.ready),
    .e5_out_group(e5_group.group)
);

bind rb_intake_fe rb_intake_fe_chk u_intake_fe_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .mode         (mode_q),
    .mode_change  (mode_change),
    .paths        (paths_q),
    .agc_l1_gain  (agc_l1_gain),
    .agc_e5a_gain (agc_e5a_gain),
    .agc_e5b_gain (agc_e5b_gain),
    .l1_take      (l1_take),
    .l1_sample    ({l1_q, l1_i}),
    .l1_out_valid (l1_out_valid),
    .l1_out_sample(l1_out_sample),
    .e5_take      (e5_take),
    .e5_upper     (e5_upper),
    .e5_sample    ({e5_q, e5_i}),
    .e5_out_valid (e5_out_valid),
    .e5_out_path  (e5_out_path),
    .e5_out_sample(e5_out_sample)
);

bind rb_intake_regs rb_intake_regs_chk #(
    .COPY_W ($bits(copy_q)),
    .COUNT_W(CountWidth)
) u_intake_regs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .hold      (hold_q),
    .copy      (copy_q),
    .count     (count_q),
    .req_valid (reg_bus.req_valid),
    .req_ready (reg_bus.req_ready),
    .resp_valid(reg_bus.resp_valid),
    .resp_err  (reg_bus.resp_err),
    .resp_rdata(reg_bus.resp_rdata)
);

bind rb_intake_agc rb_intake_agc_chk #(
    .PATHS(PATHS)
) u_intake_agc_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .live_bins(bins_live),
    .count    (count_live)
);

bind rb_intake_blank rb_intake_blank_chk #(
    .PATHS(PATHS)
) u_intake_blank_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .enable (enable),
    .hold   (hold),
    .count  (hold_live),
    .blanked(blanked)
);
