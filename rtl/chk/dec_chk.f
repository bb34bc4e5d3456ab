rb_dec_regs_chk.sv
rb_dec_regs_bind.sv
rb_dec_chk.sv
rb_dec_bind.sv
