bind rb_dec_vit rb_dec_vit_chk #(
    .QUEUE_SYMBOLS(QueueSymbols)
) u_dec_vit_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .start_valid     (start_valid),
    .start_ready     (start_ready),
    .start_continuous(start_continuous),
    .start_zero      (start_zero),
    .start_code      (start_code),
    .start_steps     (start_steps),
    .start_bits      (start_bits),
    .start_base      (start_base),
    .start_metrics   (start_metrics),
    .buf_rd_en       (buf_rd_en),
    .bit_valid       (bit_valid),
    .bit_addr        (bit_addr),
    .done_valid      (done_valid),
    .metric_update   (branch_valid_q),
    .metrics         (metric_q),
    .queue_count     (queue_count_q),
    .window_saved    (min_valid && !min_final),
    .window_metrics  (snapshot_q),
    .window_cost     (min_metric),
    .final_found     (min_valid && min_final),
    .final_state     (min_state)
);
