rb_dec_vit_chk.sv
rb_dec_vit_bind.sv
