[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -G CHANNELS=16 --top rb_sched_pick_formal rb_pkg.sv rb_sched_pick.sv rb_sched_pick_formal.sv
prep -top rb_sched_pick_formal

[files]
../../../rtl/pkg/rb_pkg.sv
../../../rtl/sched/rb_sched_pick.sv
rb_sched_pick_formal.sv
