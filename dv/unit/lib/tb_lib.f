tb_rb_afifo.sv
tb_rb_hs_cross.sv
tb_rb_ram_sp.sv
tb_rb_sync.sv
