tb_dec_front.sv
