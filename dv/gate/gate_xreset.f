-F ../../rtl/pkg/pkg.f
-F ../../rtl/models/models.f
tb_gate_xreset.sv
