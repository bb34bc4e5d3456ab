tb_dec_burst.sv
