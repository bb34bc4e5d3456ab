tb_sync_search_score.sv
