tb_sample_bfm.sv
tb_axil_bfm.sv
tb_axi_mem.sv
tb_track_probe.sv
tb_sync_probe.sv
tb_sym_driver.sv
tb_snap_probe.sv
tb_top.sv
