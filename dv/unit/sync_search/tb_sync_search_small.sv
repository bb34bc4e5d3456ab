module tb_sync_search_small;

  tb_sync_search #(.CHANNELS(8)) u_tb ();

endmodule
