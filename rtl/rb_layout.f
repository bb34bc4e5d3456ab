-F rb_full.f
top/rb_top_layout.sv
