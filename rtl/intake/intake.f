rb_intake_pack.sv
rb_intake_fe.sv
rb_intake_core.sv
rb_intake.sv
