rb_sync_pkg.sv
rb_sync_search_score.sv
rb_sync_search.sv
rb_sync.sv
