tb_sync.sv
tb_sync_small.sv
