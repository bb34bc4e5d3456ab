[tasks]
bmc
cover
free
free_cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 17
free: mode bmc
free: depth 28
free_cover: mode cover
free_cover: depth 26
cover: vcd off
free_cover: vcd off

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -D SYNTHESIS --top rb_sched_formal rb_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_nco_update_if.sv rb_init_if.sv rb_ctl_if.sv rb_chan_status_if.sv rb_ring_status_if.sv rb_ram_sp.sv fakeram7_64x256.sv fakeram7_256x256.sv rb_sched_pick.sv rb_sched_key.sv rb_sched_ctx.sv rb_sched_ctl.sv rb_sched.sv rb_sched_formal.sv
cover: read_slang -D SYNTHESIS --top rb_sched_formal rb_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_nco_update_if.sv rb_init_if.sv rb_ctl_if.sv rb_chan_status_if.sv rb_ring_status_if.sv rb_ram_sp.sv fakeram7_64x256.sv fakeram7_256x256.sv rb_sched_pick.sv rb_sched_key.sv rb_sched_ctx.sv rb_sched_ctl.sv rb_sched.sv rb_sched_formal.sv
free: read_slang -D FREE_PICK -D SYNTHESIS --top rb_sched_formal rb_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_nco_update_if.sv rb_init_if.sv rb_ctl_if.sv rb_chan_status_if.sv rb_ring_status_if.sv rb_ram_sp.sv fakeram7_64x256.sv fakeram7_256x256.sv rb_sched_pick.sv rb_sched_key.sv rb_sched_ctx.sv rb_sched_ctl.sv rb_sched.sv rb_sched_formal.sv
free_cover: read_slang -D FREE_PICK -D SYNTHESIS --top rb_sched_formal rb_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_nco_update_if.sv rb_init_if.sv rb_ctl_if.sv rb_chan_status_if.sv rb_ring_status_if.sv rb_ram_sp.sv fakeram7_64x256.sv fakeram7_256x256.sv rb_sched_pick.sv rb_sched_key.sv rb_sched_ctx.sv rb_sched_ctl.sv rb_sched.sv rb_sched_formal.sv
hierarchy -top rb_sched_formal
free: cutpoint w:dut.u_pick.win_valid w:dut.u_pick.win_ch
free_cover: cutpoint w:dut.u_pick.win_valid w:dut.u_pick.win_ch
prep -top rb_sched_formal

[files]
../../../rtl/pkg/rb_pkg.sv
../../../rtl/if/rb_job_if.sv
../../../rtl/if/rb_writeback_if.sv
../../../rtl/if/rb_nco_update_if.sv
../../../rtl/if/rb_init_if.sv
../../../rtl/if/rb_ctl_if.sv
../../../rtl/if/rb_chan_status_if.sv
../../../rtl/if/rb_ring_status_if.sv
../../../rtl/lib/rb_ram_sp.sv
../../../rtl/models/fakeram7_64x256.sv
../../../rtl/models/fakeram7_256x256.sv
../../../rtl/sched/rb_sched_pick.sv
../../../rtl/sched/rb_sched_key.sv
../../../rtl/sched/rb_sched_ctx.sv
../../../rtl/sched/rb_sched_ctl.sv
../../../rtl/sched/rb_sched.sv
rb_sched_formal.sv
