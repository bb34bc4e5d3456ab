../../../rtl/chk/rb_dec_front_chk.sv
../../../rtl/chk/rb_dec_queue_chk.sv
../../../rtl/chk/rb_dec_front_bind.sv
