`timescale 1ns / 1ps

module tb_rb_lane_code;

  tb_rb_lane #(.USE_CODE(1'b1)) u_tb ();

endmodule
