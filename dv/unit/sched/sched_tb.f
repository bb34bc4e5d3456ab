tb_sched.sv
tb_sched_small.sv
