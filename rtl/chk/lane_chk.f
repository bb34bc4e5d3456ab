rb_lane_chk.sv
rb_lane_dp_chk.sv
rb_lane_bind.sv
