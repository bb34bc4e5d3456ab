rb_pkg.sv
