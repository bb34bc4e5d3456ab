rb_comb_cordic.sv
rb_comb_rotate.sv
rb_comb_div.sv
rb_comb_log.sv
rb_comb_cn0.sv
rb_comb_ratio.sv
rb_comb_calc.sv
rb_comb_split.sv
rb_comb.sv
