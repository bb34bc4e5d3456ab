+define+RB_TB_LANES=8
+define+RB_TB_L1_CHANNELS=48
+define+RB_TB_E5_CHANNELS=32
+define+RB_TB_LOAD
tb_load_monitor.sv
-F tb_top.f
