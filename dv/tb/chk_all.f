-F ../../rtl/chk/acq_chk.f
-F ../../rtl/chk/chk_lib.f
-F ../../rtl/chk/code_chk.f
-F ../../rtl/chk/comb_chk.f
-F ../../rtl/chk/dec_chk.f
-F ../../rtl/chk/dec_front_chk.f
-F ../../rtl/chk/dec_gf_check_chk.f
-F ../../rtl/chk/dec_gf_chk.f
-F ../../rtl/chk/dec_job_chk.f
-F ../../rtl/chk/dec_ldpc_chk.f
-F ../../rtl/chk/dec_vit_chk.f
-F ../../rtl/chk/host_chk.f
-F ../../rtl/chk/intake_chk.f
-F ../../rtl/chk/lane_chk.f
-F ../../rtl/chk/lane_job_chk.f
-F ../../rtl/chk/loop_chk.f
-F ../../rtl/chk/meas_chk.f
-F ../../rtl/chk/ring_chk.f
-F ../../rtl/chk/sched_chk.f
-F ../../rtl/chk/sync_chk.f
