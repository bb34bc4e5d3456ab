tb_rb_meas.sv
