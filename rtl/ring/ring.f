rtl/ring/rb_ring_port.sv
rtl/ring/rb_ring_arb.sv
rtl/ring/rb_ring_writer.sv
rtl/ring/rb_ring.sv
