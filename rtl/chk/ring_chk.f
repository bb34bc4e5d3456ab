rb_ring_chk.sv
rb_ring_bind.sv
