bind rb_sync rb_sync_chk u_sync_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .set_taken   (set_taken),
    .pending     (pending_q),
    .pending_ch  (pending_set_q.ch),
    .loop_valid  (loop_update.valid),
    .loop_ready  (loop_update.ready),
    .loop_update (loop_update.update),
    .update_valid(update.valid),
    .update_ready(update.ready),
    .update_data (update.update),
    .record_valid(record.valid),
    .record_ready(record.ready),
    .record_last (record.last),
    .record_ring (record.ring),
    .record_data (record.data)
);
