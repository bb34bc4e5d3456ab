tb_ring.sv
