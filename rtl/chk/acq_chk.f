rb_acq_fft_chk.sv
rb_acq_chk.sv
rb_acq_bind.sv
