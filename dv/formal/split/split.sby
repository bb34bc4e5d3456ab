[tasks]
bmc
cover
finish

[options]
bmc: mode bmc
bmc: depth 12
finish: mode bmc
finish: depth 1
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla
finish: smtbmc bitwuzla

[script]
~finish: read_slang --no-implicit-memories --top rb_lane_split_formal rb_pkg.sv rb_lane_pkg.sv rb_lane_dp.sv rb_lane_split_formal.sv
~finish: prep -top rb_lane_split_formal
finish: read_slang --no-implicit-memories --top rb_lane_finish_formal rb_pkg.sv rb_lane_pkg.sv rb_lane_finish.sv rb_lane_finish_formal.sv
finish: prep -top rb_lane_finish_formal

[files]
../../../rtl/pkg/rb_pkg.sv
../../../rtl/lane/rb_lane_pkg.sv
../../../rtl/lane/rb_lane_dp.sv
../../../rtl/lane/rb_lane_finish.sv
rb_lane_split_formal.sv
rb_lane_finish_formal.sv
