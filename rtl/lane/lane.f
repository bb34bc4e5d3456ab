rb_lane_pkg.sv
rb_lane_setup.sv
rb_lane_dp.sv
rb_lane_finish.sv
rb_lane.sv
