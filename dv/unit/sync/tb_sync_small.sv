module tb_sync_small;

  tb_sync #(.CHANNELS(8)) u_tb ();

endmodule
