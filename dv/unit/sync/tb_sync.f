tb_sync.sv
