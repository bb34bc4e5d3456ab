bind rb_ring rb_ring_chk #(
    .LANES (LANES),
    .MACROS(Macros)
) u_ring_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_stream   (req_stream),
    .req_wpos     (req_wpos),
    .head_valid   (head_valid),
    .head_pop     (head_pop),
    .resp_valid   (resp_valid_q),
    .l1_valid     (l1_group.valid),
    .l1_stream    (l1_group.group.stream),
    .e5_valid     (e5_group.valid),
    .e5_stream    (e5_group.group.stream),
    .write_busy   (write_busy),
    .grant        (grant),
    .access_port  (access_port_q),
    .access_stream(access_stream_q),
    .access_wpos  (access_wpos_q),
    .words        (words),
    .low          (low)
);
