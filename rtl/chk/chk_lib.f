rb_lib_flush_lead_chk.sv
rb_lib_flush_follow_chk.sv
rb_lib_afifo_chk.sv
rb_lib_hs_cross_chk.sv
rb_lib_ram_sp_chk.sv
rb_lib_sync_rst_chk.sv
rb_lib_bind.sv
