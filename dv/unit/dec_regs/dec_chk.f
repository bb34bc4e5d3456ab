../../../rtl/chk/rb_dec_regs_chk.sv
../../../rtl/chk/rb_dec_regs_bind.sv
../../../rtl/chk/rb_dec_chk.sv
../../../rtl/chk/rb_dec_bind.sv
../../../rtl/chk/rb_cover_dec.sv
../../../rtl/chk/rb_cover_dec_bind.sv
