rb_dec_pkg.sv
rb_dec_regs.sv
