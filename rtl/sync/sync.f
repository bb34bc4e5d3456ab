rb_sync_pkg.sv
rb_sync_remainder.sv
rb_sync_step.sv
rb_sync_out.sv
rb_sync_search_score.sv
rb_sync_search.sv
rb_sync.sv
