rtl/chk/rb_comb_chk.sv
rtl/chk/rb_comb_calc_chk.sv
rtl/chk/rb_comb_bind.sv
