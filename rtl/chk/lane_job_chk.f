rb_lane_job_chk.sv
rb_lane_job_bind.sv
