bind rb_dec_gf rb_dec_gf_chk u_gf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start_valid    (start_valid),
    .start_ready    (start_ready),
    .start_code     (start_code),
    .start_base     (start_base),
    .done_valid     (done_valid),
    .done_iterations(done_iterations),
    .buf_rd_en      (buf_rd_en),
    .bit_valid      (bit_valid),
    .bit_addr       (bit_addr),
    .code_want      (code_want),
    .code_read      (code_read),
    .code_stall     (code_stall),
    .load_write     (load_write),
    .load_vector    (load_vector),
    .posterior_read (a_valid_q),
    .posterior_write(update_write),
    .message_read   (a_valid_q),
    .message_write  (message_write),
    .entry_live     (a_live),
    .entry_last     (a_last),
    .entry_position (f1_position_q),
    .row_start      (row_start),
    .row_done       (row_done),
    .syndrome_start (syndrome_start),
    .syndrome_done  (syndrome_done),
    .limit          (limit_q),
    .state_idle     (state_q == GF_IDLE),
    .fetch_active   (fetch_active_q),
    .row_closed     (row_closed_q),
    .fetch_valid    (f1_valid_q),
    .entry_valid    (b_valid_q),
    .iteration      (iteration_q),
    .first_iteration(first_iteration_q),
    .row            (row_q),
    .output_symbol  (output_symbol_q),
    .output_bit     (output_bit_q),
    .output_addr    (output_addr_q)
);

bind rb_dec_gf_row rb_dec_gf_row_chk u_row_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .entry_valid    (entry_valid),
    .entry_last     (entry_last),
    .entry_position (entry_position),
    .check_in_valid (u_valid),
    .check_in_last  (u_side_q[PermuteLatency-1].last),
    .check_out_valid(v_valid),
    .check_out_last (v_last),
    .message_write  (message_write),
    .posterior_write(posterior_write),
    .row_done       (row_done)
);

bind rb_dec_gf_load rb_dec_gf_load_chk u_load_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .pending      (pending_q),
    .pending_count(pending_count_q),
    .kept         (kept),
    .count        (count_q),
    .symbol_ready (symbol_ready_q),
    .write_valid  (write_valid),
    .write_column (write_column),
    .done         (done)
);

bind rb_dec_gf_syndrome rb_dec_gf_syndrome_chk u_syndrome_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .word_valid(word_valid_q),
    .used      (used),
    .ends      (ends)
);
