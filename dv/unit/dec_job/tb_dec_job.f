tb_dec_job.sv
