rb_cover_top.sv
rb_cover_lane.sv
rb_cover_sched.sv
rb_cover_loop.sv
rb_cover_loop_regs.sv
rb_cover_meas.sv
rb_cover_host_ring.sv
rb_cover_host_regs.sv
rb_cover_sync.sv
rb_cover_sync_search.sv
rb_cover_dec.sv
rb_cover_bind.sv
