[tasks]
prove
cover
top

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
cover: vcd off
top: mode prove
top: depth 1

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --no-implicit-memories -G CHANNELS=16 --top rb_sched_pick_formal rb_pkg.sv rb_sched_pick.sv rb_sched_pick_formal.sv
cover: read_slang --no-implicit-memories -G CHANNELS=16 --top rb_sched_pick_formal rb_pkg.sv rb_sched_pick.sv rb_sched_pick_formal.sv
top: read_slang --no-implicit-memories -G CHANNELS=80 -D LEVELS=3 --top rb_sched_pick_formal rb_pkg.sv rb_sched_pick.sv rb_sched_pick_formal.sv
prep -top rb_sched_pick_formal

[files]
../../../rtl/pkg/rb_pkg.sv
../../../rtl/sched/rb_sched_pick.sv
rb_sched_pick_formal.sv
