tb_sync_search.sv
tb_sync_search_small.sv
