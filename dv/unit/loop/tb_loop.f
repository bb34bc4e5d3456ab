tb_loop.sv
