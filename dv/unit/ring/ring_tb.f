dv/unit/ring/tb_ring.sv
