module rb_cover_host_ring
  import rb_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      admit,
    input logic      input_drop,
    input rec_type_t rec_type,
    input logic      resp_valid,
    input axi_resp_t resp,
    input logic      stopped
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // records taken into a host ring, by kind
  c_record_dump :
  cover property (admit && rec_type == REC_DUMP);
  c_record_meas :
  cover property (admit && rec_type == REC_MEAS);
  c_record_symbol :
  cover property (admit && rec_type == REC_SYM);
  c_record_acq :
  cover property (admit && rec_type == REC_ACQ);
  c_record_dec :
  cover property (admit && rec_type == REC_DEC);
  c_record_dropped :
  cover property (input_drop);

  // write responses that stop a ring
  c_dma_slverr :
  cover property (resp_valid && !stopped && resp == AXI_SLVERR);
  c_dma_decerr :
  cover property (resp_valid && !stopped && resp == AXI_DECERR);

endmodule
