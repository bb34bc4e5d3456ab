rb_ring_port.sv
rb_ring_arb.sv
rb_ring_writer.sv
rb_ring.sv
