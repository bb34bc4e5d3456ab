rtl/loop/rb_loop.sv
