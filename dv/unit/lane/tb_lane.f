tb_rb_lane.sv
tb_rb_lane_code.sv
