rb_dec_pkg.sv
rb_dec_vit_min.sv
rb_dec_vit.sv
