rb_dec_pkg.sv
rb_dec_front_pkg.sv
rb_dec_vit_min.sv
rb_dec_vit.sv
rb_dec_ldpc_code.sv
rb_dec_ldpc_syndrome.sv
rb_dec_ldpc_row.sv
rb_dec_ldpc.sv
rb_dec_gf_conv.sv
rb_dec_gf_check.sv
rb_dec_gf_normalize.sv
rb_dec_gf_permute.sv
rb_dec_gf_load.sv
rb_dec_gf_syndrome.sv
rb_dec_gf_row.sv
rb_dec_gf.sv
rb_dec_front_align.sv
rb_dec_queue.sv
rb_dec_front.sv
rb_dec_feed.sv
rb_dec_window.sv
rb_dec_record.sv
rb_dec_job.sv
rb_dec_regs.sv
rb_dec.sv
