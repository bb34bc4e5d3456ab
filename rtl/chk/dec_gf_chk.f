rb_dec_gf_chk.sv
rb_dec_gf_row_chk.sv
rb_dec_gf_load_chk.sv
rb_dec_gf_syndrome_chk.sv
rb_dec_gf_bind.sv
