rb_comb_chk.sv
rb_comb_calc_chk.sv
rb_comb_bind.sv
