tb_acq_fft.sv
tb_acq.sv
