rb_sync_bit.sv
rb_sync_rst.sv
rb_flush_lead.sv
rb_flush_follow.sv
rb_afifo.sv
rb_hs_cross.sv
rb_ram_sp.sv
