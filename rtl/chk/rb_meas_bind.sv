bind rb_meas rb_meas_chk #(
    .LANES   (LANES),
    .CHANNELS(CHANNELS)
) u_meas_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fe_clk               (fe_clk),
    .fe_rst_n             (fe_rst_n),
    .reg_req_valid        (regs.req_valid),
    .reg_req_ready        (regs.req_ready),
    .reg_resp_valid       (regs.resp_valid),
    .record_valid         (record.valid),
    .record_ready         (record.ready),
    .record_last          (record.last),
    .record_ring          (record.ring),
    .record_data          (record.data),
    .job_fire             (job_fire),
    .capture_valid        (capture_valid),
    .capture_room         (capture_room),
    .epoch_open           (epoch_open),
    .latch_idle           (latch_idle),
    .epoch_record_valid   (epoch_record_valid),
    .epoch_record_reported(epoch_record_reported),
    .epoch_record_absent  (epoch_record_absent),
    .epoch_record_missing (epoch_record_missing),
    .mark_valid           (core_mark_valid),
    .mark_record_valid    (mark_record_valid),
    .mark_record_ready    (mark_record_ready),
    .pps_out              (pps_out),
    .known_tick           (known_tick),
    .tick_valid           (core_tick_valid),
    .tick_fresh           (core_tick_word[TICK_W])
);

bind rb_meas_latch rb_meas_latch_chk #(
    .DEPTH_LOG2(DEPTH_LOG2)
) u_latch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .capture_valid(capture_valid),
    .capture_room (capture_room),
    .count        (count_q),
    .push         (push),
    .pop          (pop),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_ch       (out_ch)
);
