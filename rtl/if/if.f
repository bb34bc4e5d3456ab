rb_chan_status_if.sv
rb_chip_if.sv
rb_ctl_if.sv
rb_disc_if.sv
rb_dump_if.sv
rb_group_if.sv
rb_init_if.sv
rb_job_if.sv
rb_mem_wr_if.sv
rb_nco_update_if.sv
rb_record_if.sv
rb_reg_if.sv
rb_ring_rd_if.sv
rb_ring_status_if.sv
rb_sec_rd_if.sv
rb_sym_if.sv
rb_writeback_if.sv
