rb_sync_chk.sv
rb_sync_bind.sv
