rb_dec_gf_conv_chk.sv
rb_dec_gf_check_chk.sv
rb_dec_gf_check_bind.sv
