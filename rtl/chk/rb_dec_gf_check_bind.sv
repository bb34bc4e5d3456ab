bind rb_dec_gf_check rb_dec_gf_check_chk u_gf_check_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid_q),
    .in_last       (in_last_q),
    .position      (position_q),
    .row_end       (row_end),
    .out_valid     (out_valid),
    .out_vector    (out_vector),
    .out_last      (out_last),
    .tick_last     (tick_last),
    .forward_done  (forward_done),
    .backward_done (backward_done),
    .input_write   (receive),
    .input_read    (input_read),
    .output_write  (output_write),
    .output_read   (output_read),
    .backward_write(backward_write),
    .backward_read (backward_read)
);

bind rb_dec_gf_conv rb_dec_gf_conv_chk u_gf_conv_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .load_x (load_x),
    .load_y (load_y),
    .chain  (chain),
    .start  (start),
    .issuing(issue_q),
    .step   (step_q),
    .done   (done)
);
