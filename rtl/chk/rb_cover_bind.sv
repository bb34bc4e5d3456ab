bind rb_top rb_cover_top u_cover_top (
    .core_clk       (core_clk),
    .fe_clk         (fe_clk),
    .core_rst_n     (core_rst_n),
    .fe_rst_n       (fe_rst_n),
    .core_rst_sync_n(core_rst_sync_n),
    .fe_rst_sync_n  (fe_rst_sync_n),
    .channels_live  (|chan_live),
    .samples_valid  (l1_valid || e5_valid),
    .host_request   (s_axil_awvalid || s_axil_wvalid || s_axil_arvalid),
    .dma_active     (m_axi_awvalid || m_axi_wvalid)
);

bind rb_lane rb_cover_lane u_cover_lane (
    .clk        (clk),
    .rst_n      (rst_n),
    .dump_fire  (dump.valid && dump.ready),
    .dump_offset(dump.dump.offset)
);

bind rb_sched rb_cover_sched u_cover_sched (
    .clk             (clk),
    .rst_n           (rst_n),
    .commit_in_flight(commit_accept && busy_pad[event_ch[ChIdxW-1:0]]),
    .start_in_flight (start_accept && busy_pad[event_ch[ChIdxW-1:0]]),
    .stop_in_flight  (stop_fire && busy_pad[event_ch[ChIdxW-1:0]])
);

bind rb_loop rb_cover_loop u_cover_loop (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_write   (init_write),
    .init_ch      (init_ch_q),
    .closed_write (closed_write),
    .ch           (job_q.ch),
    .split        (job_q.split),
    .code_disc    (job_q.code_disc),
    .mode_in      (state_q.mode),
    .mode_out     (state_new.mode),
    .aid_valid    (aid_valid_q),
    .aid_on       (state_q.aid_on),
    .sp_event     (sp_event),
    .coast_timeout(coast_timeout),
    .open_update  (update.valid && update.ready && update.update.ctl.mode == MODE_OPEN)
);

bind rb_loop_regs rb_cover_loop_regs u_cover_loop_regs (
    .clk       (clk),
    .rst_n     (rst_n),
    .loop_take (loop_take),
    .loop_ch   (loop_ch),
    .rate_write(regs.req_valid && regs.req_write && name == REG_AID_RATE),
    .ctl_write (regs.req_valid && regs.req_write && name == REG_AID_CTL),
    .write_ch  (req_ch)
);

bind rb_meas_latch rb_cover_meas u_cover_meas (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_fire       (out_valid && out_ready),
    .out_wrap       (out_wrap),
    .out_epoch_count(out_epoch_count),
    .out_code_idx   (out_code_idx),
    .out_code_frac  (out_code_frac),
    .out_code_rate  (out_code_rate)
);

bind rb_host_ring rb_cover_host_ring u_cover_host_ring (
    .clk       (clk),
    .rst_n     (rst_n),
    .admit     (admit),
    .input_drop(input_drop),
    .rec_type  (header.rec_type),
    .resp_valid(resp_valid),
    .resp      (resp),
    .stopped   (stopped_q)
);

bind rb_host_regs rb_cover_host_regs u_cover_host_regs (
    .clk         (clk),
    .rst_n       (rst_n),
    .write_done  (s_axil_bvalid && s_axil_bready),
    .write_resp  (axi_resp_t'(s_axil_bresp)),
    .read_done   (s_axil_rvalid && s_axil_rready),
    .read_resp   (axi_resp_t'(s_axil_rresp)),
    .sync_refused(state_q == ST_CHECK && check_count_q == CheckLast && check_error == CFG_ERR_SYNC)
);

bind rb_sync_step rb_cover_sync u_cover_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .step      (step_q),
    .current   (from_set && current_q),
    .changed   (changed_p_q),
    .aligned   (aligned_on_p_q),
    .histogram (hist_on_p_q),
    .move_epoch(move_epoch_next),
    .symbol_on (complete_symbol)
);

bind rb_sync_search rb_cover_sync_search #(
    .CHANNELS(CHANNELS)
) u_cover_sync_search (
    .clk           (clk),
    .rst_n         (rst_n),
    .request_valid (request_valid),
    .request_queued(1'(((1 << CH_W)'(queued_q)) >> request.ch)),
    .drop_valid    (drop_valid),
    .drop_ch       (drop_ch),
    .search_drop   (drop_hit),
    .search_lock   (score_done && score_lock && !score_abort),
    .magnitude     (slot_q.magnitude),
    .write_held    (write_pending_q && result_ch_valid && !write_drop),
    .write_ch      (write_ch_q),
    .consume_valid (consume_valid),
    .consume_ch    (consume_ch)
);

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
    .record_mask_split(formats[record.data[15:13]].sections[record.data[17:16]].ctrl.mask_split),
    .record_kind(record.data[111:110]),
    .gf_done(gf_done_valid),
    .gf_syndrome_zero(gf_done_syndrome_zero),
    .gf_iterations(gf_done_iterations),
    .gf_iter_limit(gf_start_code.list.iter_limit)
);
