rb_meas_fe.sv
rb_meas_regs.sv
rb_meas_epoch.sv
rb_meas_latch.sv
rb_meas_rec.sv
rb_meas.sv
