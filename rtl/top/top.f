rb_top.sv
