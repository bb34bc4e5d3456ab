[tasks]
bmc
step full
step_cover full

[options]
bmc: mode bmc
bmc: depth 140
step: mode prove
step: depth 16
step_cover: mode cover
step_cover: depth 46
step_cover: vcd off

[engines]
bmc: abc bmc3
full: smtbmc yices

[script]
bmc: read_slang --no-implicit-memories --top rb_lane_progress_formal rb_pkg.sv rb_lane_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_dump_if.sv rb_ring_rd_if.sv rb_chip_if.sv rb_lane_setup.sv rb_lane_dp.sv rb_lane_finish.sv rb_lane.sv rb_lane_progress_formal.sv
full: read_slang --no-implicit-memories -D FULL_PASS --top rb_lane_progress_formal rb_pkg.sv rb_lane_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_dump_if.sv rb_ring_rd_if.sv rb_chip_if.sv rb_lane_setup.sv rb_lane_dp.sv rb_lane_finish.sv rb_lane.sv rb_lane_progress_formal.sv
hierarchy -top rb_lane_progress_formal
bmc: cutpoint w:dut.u_setup.result w:dut.dp_group w:dut.ring_word
full: cutpoint w:dut.u_setup.result
prep -top rb_lane_progress_formal

[files]
../../../rtl/pkg/rb_pkg.sv
../../../rtl/lane/rb_lane_pkg.sv
../../../rtl/if/rb_job_if.sv
../../../rtl/if/rb_writeback_if.sv
../../../rtl/if/rb_dump_if.sv
../../../rtl/if/rb_ring_rd_if.sv
../../../rtl/if/rb_chip_if.sv
../../../rtl/lane/rb_lane_setup.sv
../../../rtl/lane/rb_lane_dp.sv
../../../rtl/lane/rb_lane_finish.sv
../../../rtl/lane/rb_lane.sv
rb_lane_progress_formal.sv
