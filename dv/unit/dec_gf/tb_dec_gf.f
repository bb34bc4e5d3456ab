tb_dec_gf.sv
