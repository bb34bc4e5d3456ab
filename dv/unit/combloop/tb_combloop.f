tb_combloop.sv
