bind rb_dec_feed rb_dec_feed_chk #(
    .OUTSTANDING(OUTSTANDING)
) u_dec_feed_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .mem_rd_valid     (mem_rd_valid),
    .mem_rd_ready     (mem_rd_ready),
    .mem_rd_addr      (mem_rd_addr),
    .mem_rd_data_valid(mem_rd_data_valid),
    .count            (count_q),
    .idle             (idle),
    .start            (start),
    .abort            (abort)
);
