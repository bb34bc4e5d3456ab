bind rb_acq_fft rb_acq_fft_chk u_fft_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .advance  (advance),
    .in_data  (in_data),
    .in_tag   (in_tag),
    .in_pos   (in_pos),
    .out_valid(out_valid),
    .out_pos  (out_pos),
    .out_data (out_data),
    .out_tag  (out_tag)
);
