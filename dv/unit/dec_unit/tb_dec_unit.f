tb_dec_unit.sv
