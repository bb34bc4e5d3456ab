rb_host_chk.sv
rb_host_ring_chk.sv
rb_host_bind.sv
