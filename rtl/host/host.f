rb_host_cfg_check.sv
rb_host_axil.sv
rb_host_cmd.sv
rb_host_global.sv
rb_host_shadow.sv
rb_host_stage.sv
rb_host_regs.sv
rb_host_ring.sv
rb_host_dma.sv
rb_host.sv
