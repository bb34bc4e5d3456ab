rtl/chk/rb_loop_chk.sv
rtl/chk/rb_loop_bind.sv
