rb_sched_chk.sv
rb_sched_bind.sv
