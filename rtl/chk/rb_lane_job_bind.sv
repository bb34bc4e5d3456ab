bind rb_lane rb_lane_job_chk #(
    .LANE(LANE)
) u_lane_job_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_valid      (job.valid),
    .job_ready      (job.ready),
    .job_split      (job.job.cfg.lane.split),
    .ring_resp_valid(ring.resp_valid),
    .wb_valid       (writeback.valid),
    .wb_ready       (writeback.ready)
);
