rb_acq_pkg.sv
rb_acq_twiddle_rom.sv
rb_acq_delay.sv
rb_acq_fft_stage.sv
rb_acq_fft.sv
rb_acq_regs.sv
rb_acq_snap.sv
rb_acq_code.sv
rb_acq_feed.sv
rb_acq_spectrum.sv
rb_acq_peaks.sv
rb_acq.sv
