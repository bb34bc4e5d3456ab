tb_code.sv
tb_code_layout.sv
