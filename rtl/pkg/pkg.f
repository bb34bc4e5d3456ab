rtl/pkg/rb_pkg.sv
