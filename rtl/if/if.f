rtl/if/rb_chan_status_if.sv
rtl/if/rb_chip_if.sv
rtl/if/rb_ctl_if.sv
rtl/if/rb_disc_if.sv
rtl/if/rb_dump_if.sv
rtl/if/rb_group_if.sv
rtl/if/rb_init_if.sv
rtl/if/rb_job_if.sv
rtl/if/rb_mem_wr_if.sv
rtl/if/rb_nco_update_if.sv
rtl/if/rb_record_if.sv
rtl/if/rb_ring_rd_if.sv
rtl/if/rb_ring_status_if.sv
rtl/if/rb_writeback_if.sv
