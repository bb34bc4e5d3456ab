tb_dec_gf_check.sv
