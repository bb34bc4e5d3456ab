tb_dec_regs.sv
tb_dec_regs_small.sv
