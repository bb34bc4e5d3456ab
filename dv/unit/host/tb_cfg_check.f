tb_cfg_check.sv
