rtl/intake/rb_intake_pack.sv
rtl/intake/rb_intake_fe.sv
rtl/intake/rb_intake_core.sv
rtl/intake/rb_intake.sv
