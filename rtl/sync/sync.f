rb_sync.sv
