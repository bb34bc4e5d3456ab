rb_intake_chk.sv
rb_intake_fe_chk.sv
rb_intake_regs_chk.sv
rb_intake_agc_chk.sv
rb_intake_blank_chk.sv
rb_intake_bind.sv
