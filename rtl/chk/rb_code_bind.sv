bind rb_code rb_code_chk #(
    .PORTS    (LANES + 1),
    .REQUEST_W(RequestWidth),
    .HOST_W   (HostRequestWidth)
) u_code_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_valid   (port_req_valid),
    .req_ready   (port_req_ready),
    .req_beats   (port_req_beats),
    .req_payload (port_req_payload),
    .beat_valid  (port_beat_valid),
    .beat_last   (port_beat_last),
    .host_valid  (host_request_valid),
    .host_ready  (host_request_ready),
    .host_payload(host_request),
    .host_held   (host_valid_q),
    .bank_host   (bank_host),
    .bank_grant  (bank_grant),
    .code_request(code_request),
    .code_grant  (code_grant),
    .host_slot   (host_slot),
    .slot_request(slot_request),
    .slot_grant  (slot_grant),
    .host_sec    (host_sec),
    .sec_request (sec_request),
    .sec_grant   (sec_grant)
);

bind rb_code_ram_gen rb_code_ram_gen_chk #(
    .PART_SLOTS  (PartSlots),
    .PART_COUNT_W(PartCountWidth)
) u_code_ram_gen_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .plan_push      (plan_push),
    .part_pop       (part_pop),
    .part_count_q   (part_count_q),
    .fetch_valid    (fetch_valid),
    .fetch_taken    (fetch_taken),
    .fill_valid     (fill_valid),
    .fetch_wait     (fetch_state_q == FETCH_WAIT),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .extract_valid_q(extract_valid_q),
    .extract_last_q (extract_last_q),
    .extract_consume(extract_consume)
);
