module rb_cover_host_regs
  import rb_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      write_done,
    input axi_resp_t write_resp,
    input logic      read_done,
    input axi_resp_t read_resp,
    input logic      sync_refused
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // error answers of the register port
  c_axil_write_slverr :
  cover property (write_done && write_resp == AXI_SLVERR);
  c_axil_read_slverr :
  cover property (read_done && read_resp == AXI_SLVERR);

  // commit refused for its symbol settings
  c_commit_refused_sync :
  cover property (sync_refused);

endmodule
