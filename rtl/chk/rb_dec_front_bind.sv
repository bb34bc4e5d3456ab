bind rb_dec_front rb_dec_front_chk #(
    .FIFO_DEPTH(FifoDepth)
) u_dec_front_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .fifo_count(fifo_count_q),
    .head_item(head_item),
    .head_stream(head.stream),
    .p1_item(p1_q.valid && p1_q.item),
    .p1_stream(p1_q.op.stream),
    .p2_item(p2_q.valid && p2_q.item),
    .p2_stream(p2_q.op.stream),
    .p3_item(p3_q.valid && p3_q.item),
    .p3_stream(p3_q.op.stream),
    .p2_active(p2_q.active),
    .p3_active(p3_q.active),
    .window_end       (p3_q.active && p3_q.info.continuous && p3_calc_q.at_last &&
                       next_status.mode == MODE_ALIGNED),
    .window_pending(p3_calc_q.state.pend_valid),
    .window_job(make_job),
    .mem_rd_valid(mem_rd_valid),
    .mem_rd_ready(mem_rd_ready),
    .mem_rd_data_valid(mem_rd_data_valid),
    .ev_full(ev_full),
    .ev_overwrite(ev_overwrite)
);

bind rb_dec_queue rb_dec_queue_chk #(
    .JOBS(JOBS)
) u_dec_queue_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .enq_valid   (enq_valid),
    .accept      (accept),
    .full        (full),
    .count       (count_q),
    .used        (used_q),
    .dead        (dead_q),
    .stale       (stale_q),
    .hit         (hit),
    .copy_hit    (copy_hit),
    .head_dead   (head_dead),
    .head_stale  (head_stale),
    .loaded      (loaded_q),
    .read_pending(read_pending_q),
    .pop         (pop),
    .drop_stale  (drop_stale),
    .copy_flushed(copy_flushed),
    .copy_valid  (copy_valid_q),
    .job_valid   (job_valid),
    .job_ready   (job_ready),
    .job_abort   (job_abort),
    .job_copied  (job_copied)
);
