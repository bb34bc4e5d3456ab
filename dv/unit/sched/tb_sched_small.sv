module tb_sched_small;

  tb_sched #(
      .LANES      (2),
      .L1_CHANNELS(4),
      .E5_CHANNELS(4)
  ) u_tb ();

endmodule
