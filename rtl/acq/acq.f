rb_acq_pkg.sv
rb_acq_twiddle_rom.sv
rb_acq_delay.sv
rb_acq_fft_stage.sv
rb_acq_fft.sv
