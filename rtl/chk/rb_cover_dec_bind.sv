bind rb_dec rb_cover_dec #(
    .L1_CHANNELS(L1_CHANNELS),
    .E5_CHANNELS(E5_CHANNELS),
    .STREAM_W   (rb_dec_pkg::DEC_STREAM_W)
) u_cover_dec (
    .clk(clk),
    .rst_n(rst_n),
    .link_valid(symbols.valid),
    .link_flush(symbols.item.flush),
    .link_ch(symbols.item.ch),
    .commit_valid(commit_valid),
    .commit_stream(commit_stream),
    .job_take(job_valid && job_ready),
    .job_stream(job.stream),
    .job_inverted(job.inverted),
    .job_pattern(formats[job.format].ctrl.align == rb_dec_pkg::ALIGN_PATTERN),
    .job_abort(job_abort),
    .job_copied(job_copied),
    .confirm_fail(u_front.p3_q.active && u_front.p3_calc_q.at_confirm && !u_front.make_job
        && u_front.p3_calc_q.status.mode == rb_dec_front_pkg::MODE_CONFIRM),
    .ev_lost(ev_lost),
    .ev_drop(ev_drop),
    .ev_fail(ev_fail),
    .ev_slip(ev_slip),
    .record_fire(record.valid && record.ready),
    .record_last(record.last),
    .record_continuous(record.data[63]),
    .record_codeword(record.data[12]),
    .record_mask_split(formats[record.data[15:13]].sections[record.data[17:16]].ctrl.mask_split)
);
