rb_meas_chk.sv
rb_meas_latch_chk.sv
rb_meas_bind.sv
