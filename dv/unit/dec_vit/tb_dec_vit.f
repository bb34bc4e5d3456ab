tb_dec_vit.sv
