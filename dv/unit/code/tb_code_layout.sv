module tb_code_layout;
  tb_code #(
      .Lanes   (2),
      .Channels(8)
  ) u_tb ();
endmodule
