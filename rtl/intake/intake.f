rb_intake_pkg.sv
rb_intake_pack.sv
rb_intake_dc.sv
rb_intake_blank.sv
rb_intake_notch.sv
rb_intake_agc.sv
rb_intake_chain.sv
rb_intake_regs.sv
rb_intake_fe.sv
rb_intake_core.sv
rb_intake.sv
