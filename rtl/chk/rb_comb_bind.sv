bind rb_comb rb_comb_chk #(
    .LANES       (LANES),
    .SLOTS       (Slots),
    .SLOT_INDEX_W(SlotW)
) u_comb_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lane_valid  (lane_valid),
    .lane_ready  (lane_ready),
    .lane_dump   (lane_dump),
    .take        (take),
    .taken_ch    (taken.ch),
    .write_ptr   (write_ptr_q),
    .read_ptr    (read_ptr_q),
    .calc_valid  (calc_valid),
    .calc_slot   (calc_slot),
    .record_valid(record.valid),
    .record_ready(record.ready),
    .record_last (record.last),
    .record_ring (record.ring),
    .record_data (record.data),
    .disc_valid  (disc.valid),
    .disc_ready  (disc.ready),
    .disc_data   (disc.disc)
);

bind rb_comb_calc rb_comb_calc_chk u_calc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_valid  (valid_q[StageRead]),
    .write_valid (valid_q[StageWrite]),
    .ram_en      (ram_en),
    .ram_we      (ram_we),
    .cn0_avg_log2(cn0_block.avg_log2),
    .cn0_dumps   (cn0_block.dumps)
);
