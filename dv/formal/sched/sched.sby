[tasks]
bmc ownership
cover ownership
free ownership
free_cover ownership
commit shadow
commit_cover shadow

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 17
free: mode bmc
free: depth 28
free_cover: mode cover
free_cover: depth 26
commit: mode bmc
commit: depth 120
commit_cover: mode cover
commit_cover: depth 40
cover: vcd off
free_cover: vcd off
commit_cover: vcd off

[engines]
ownership: smtbmc bitwuzla
commit: abc bmc3
commit_cover: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS --top rb_sched_formal rb_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_nco_update_if.sv rb_init_if.sv rb_ctl_if.sv rb_chan_status_if.sv rb_ring_status_if.sv rb_ram_sp.sv fakeram7_64x256.sv fakeram7_256x256.sv rb_sched_pick.sv rb_sched_key.sv rb_sched_ctx.sv rb_sched_ctl.sv rb_sched.sv rb_sched_formal.sv
cover: read_slang -D SYNTHESIS --top rb_sched_formal rb_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_nco_update_if.sv rb_init_if.sv rb_ctl_if.sv rb_chan_status_if.sv rb_ring_status_if.sv rb_ram_sp.sv fakeram7_64x256.sv fakeram7_256x256.sv rb_sched_pick.sv rb_sched_key.sv rb_sched_ctx.sv rb_sched_ctl.sv rb_sched.sv rb_sched_formal.sv
free: read_slang -D FREE_PICK -D SYNTHESIS --top rb_sched_formal rb_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_nco_update_if.sv rb_init_if.sv rb_ctl_if.sv rb_chan_status_if.sv rb_ring_status_if.sv rb_ram_sp.sv fakeram7_64x256.sv fakeram7_256x256.sv rb_sched_pick.sv rb_sched_key.sv rb_sched_ctx.sv rb_sched_ctl.sv rb_sched.sv rb_sched_formal.sv
free_cover: read_slang -D FREE_PICK -D SYNTHESIS --top rb_sched_formal rb_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_nco_update_if.sv rb_init_if.sv rb_ctl_if.sv rb_chan_status_if.sv rb_ring_status_if.sv rb_ram_sp.sv fakeram7_64x256.sv fakeram7_256x256.sv rb_sched_pick.sv rb_sched_key.sv rb_sched_ctx.sv rb_sched_ctl.sv rb_sched.sv rb_sched_formal.sv
shadow: read_slang -D SYNTHESIS --top rb_sched_commit_formal rb_pkg.sv rb_job_if.sv rb_writeback_if.sv rb_nco_update_if.sv rb_init_if.sv rb_ctl_if.sv rb_chan_status_if.sv rb_ring_status_if.sv rb_ram_sp.sv fakeram7_64x256.sv fakeram7_256x256.sv rb_sched_pick.sv rb_sched_key.sv rb_sched_ctx.sv rb_sched_ctl.sv rb_sched.sv rb_sched_commit_formal.sv
ownership: hierarchy -top rb_sched_formal
shadow: hierarchy -top rb_sched_commit_formal
free: cutpoint w:dut.u_pick.win_valid w:dut.u_pick.win_ch
free_cover: cutpoint w:dut.u_pick.win_valid w:dut.u_pick.win_ch
shadow: cutpoint w:dut.u_pick.win_valid w:dut.u_pick.win_ch w:dut.pick_complete w:dut.u_ctl.start_err
ownership: prep -top rb_sched_formal
shadow: prep -top rb_sched_commit_formal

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
rb_sched_commit_formal.sv
