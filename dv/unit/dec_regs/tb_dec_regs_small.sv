module tb_dec_regs_small;

  tb_dec_regs #(
      .L1_CHANNELS(4),
      .E5_CHANNELS(4),
      .MEM_WORDS  (256),
      .JOBS       (16)
  ) u_tb ();

endmodule
