rb_sync_chk.sv
rb_sym_link_chk.sv
rb_sync_bind.sv
rb_sync_search_chk.sv
rb_sync_search_bind.sv
