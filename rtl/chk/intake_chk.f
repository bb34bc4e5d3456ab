rtl/chk/rb_intake_chk.sv
rtl/chk/rb_intake_bind.sv
