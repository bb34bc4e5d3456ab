bind rb_loop rb_loop_chk u_loop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .take_init   (take_init),
    .take_disc   (take_disc),
    .init_valid  (init.valid),
    .init_ready  (init.ready),
    .init_ch     (init.ch),
    .init_gen    (init.gen),
    .disc_valid  (disc.valid),
    .disc_ready  (disc.ready),
    .disc_data   (disc.disc),
    .update_valid(update.valid),
    .update_ready(update.ready),
    .update_data (update.update),
    .ram_en      (ram_en),
    .ram_we      (ram_we)
);
