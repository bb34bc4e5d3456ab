module rb_cover_top (
    input logic core_clk,
    input logic fe_clk,
    input logic core_rst_n,
    input logic fe_rst_n,
    input logic core_rst_sync_n,
    input logic fe_rst_sync_n,
    input logic channels_live,
    input logic samples_valid,
    input logic host_request,
    input logic dma_active
);

  // one reset alone while the other domain runs, with traffic in flight
  c_core_reset_in_traffic :
  cover property (@(posedge core_clk) $fell(
      core_rst_n
  ) && core_rst_sync_n && fe_rst_n && channels_live);
  // the block drops its valids with the pin, so the beat is the one offered at the edge before
  c_core_reset_in_dma :
  cover property (@(posedge core_clk) $fell(core_rst_n) && core_rst_sync_n && $past(dma_active));
  c_fe_reset_in_traffic :
  cover property (@(posedge fe_clk) $fell(
      fe_rst_n
  ) && fe_rst_sync_n && core_rst_n && samples_valid);

  // a transfer offered in the first cycle after a reset ends
  c_host_access_after_core_reset :
  cover property (@(posedge core_clk) $rose(core_rst_n) && host_request);
  c_host_access_core_released :
  cover property (@(posedge core_clk) $rose(core_rst_sync_n) && host_request);
  c_samples_after_fe_reset :
  cover property (@(posedge fe_clk) $rose(fe_rst_n) && samples_valid);
  c_samples_fe_released :
  cover property (@(posedge fe_clk) $rose(fe_rst_sync_n) && samples_valid);

endmodule
