rb_loop_chk.sv
rb_loop_bind.sv
