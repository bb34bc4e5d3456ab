rtl/comb/rb_comb_cordic.sv
rtl/comb/rb_comb_div.sv
rtl/comb/rb_comb_calc.sv
rtl/comb/rb_comb.sv
