rb_loop.sv
