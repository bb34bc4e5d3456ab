tb_dec_ldpc.sv
