+define+RB_TB_NETLIST
-F ../../rtl/pkg/pkg.f
-F ../../rtl/models/models.f
rb_top.sv
-F ../tb/tb_top_2lane.f
