rb_loop_regs.sv
rb_loop_calc.sv
rb_loop.sv
