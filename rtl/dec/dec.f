rb_dec_pkg.sv
