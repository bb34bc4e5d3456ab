tb_acq_fft.sv
