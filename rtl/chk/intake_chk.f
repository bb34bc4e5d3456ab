rb_intake_chk.sv
rb_intake_bind.sv
