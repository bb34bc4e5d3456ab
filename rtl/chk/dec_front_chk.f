rb_dec_front_chk.sv
rb_dec_queue_chk.sv
rb_dec_front_bind.sv
