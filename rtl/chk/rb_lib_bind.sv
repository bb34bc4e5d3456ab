bind rb_flush_lead rb_lib_flush_lead_chk #(
    .STATE_W($bits(state_q))
) u_lib_flush_lead_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .follow_up_n(follow_up_n),
    .ack_sync   (ack_sync),
    .state      (state_q),
    .open       (open),
    .clear      (clear)
);

bind rb_flush_follow rb_lib_flush_follow_chk #(
    .STATE_W($bits(state_q))
) u_lib_flush_follow_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_sync(req_sync),
    .state   (state_q),
    .open    (open),
    .clear   (clear)
);

bind rb_afifo rb_lib_afifo_chk #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_lib_afifo_chk (
    .wclk           (wclk),
    .wrst_n         (wrst_n),
    .w_valid        (w_valid),
    .w_ready        (w_ready),
    .rclk           (rclk),
    .rrst_n         (rrst_n),
    .r_valid        (r_valid),
    .r_ready        (r_ready),
    .r_data         (r_data),
    .write_open     (write_open),
    .write_clear    (write_clear),
    .write_full     (write_full),
    .write_bin_q    (write_bin_q),
    .write_gray_q   (write_gray_q),
    .read_gray_sync (read_gray_sync),
    .read_open      (read_open),
    .read_clear     (read_clear),
    .read_empty     (read_empty),
    .read_bin_q     (read_bin_q),
    .read_gray_q    (read_gray_q),
    .write_gray_sync(write_gray_sync)
);

bind rb_hs_cross rb_lib_hs_cross_chk #(
    .WIDTH(WIDTH)
) u_lib_hs_cross_chk (
    .sclk            (sclk),
    .srst_n          (srst_n),
    .s_valid         (s_valid),
    .s_ready         (s_ready),
    .dclk            (dclk),
    .drst_n          (drst_n),
    .d_valid         (d_valid),
    .source_open     (source_open),
    .source_clear    (source_clear),
    .dest_open       (dest_open),
    .dest_clear      (dest_clear),
    .send_toggle_q   (send_toggle_q),
    .take_toggle_q   (take_toggle_q),
    .take_toggle_sync(take_toggle_sync),
    .hold_q          (hold_q)
);

bind rb_ram_sp rb_lib_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_lib_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind rb_sync_rst rb_lib_sync_rst_chk #(
    .STAGES(STAGES)
) u_lib_sync_rst_chk (
    .clk     (clk),
    .rst_in_n(rst_in_n),
    .rst_n   (rst_n)
);
