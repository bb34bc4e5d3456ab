rb_dec_job_chk.sv
rb_dec_feed_chk.sv
rb_dec_job_bind.sv
rb_dec_feed_bind.sv
