rb_sched_pick.sv
rb_sched_key.sv
rb_sched_ctx.sv
rb_sched_ctl.sv
rb_sched.sv
