rb_sync_pkg.sv
rb_sync.sv
