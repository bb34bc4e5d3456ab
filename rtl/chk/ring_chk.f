rtl/chk/rb_ring_chk.sv
rtl/chk/rb_ring_bind.sv
