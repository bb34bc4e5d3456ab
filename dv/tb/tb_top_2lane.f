+define+RB_TB_LANES=2
-F tb_top.f
