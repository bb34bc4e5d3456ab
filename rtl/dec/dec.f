rb_dec_pkg.sv
rb_dec_front_pkg.sv
rb_dec_front_align.sv
rb_dec_queue.sv
rb_dec_front.sv
