module rb_cover_sync (
    input logic       clk,
    input logic       rst_n,
    input logic       step,
    input logic       current,
    input logic       changed,
    input logic       aligned,
    input logic       histogram,
    input logic       move_epoch,
    input logic [1:0] symbol_on
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // settings change of a running channel
  c_settings_flush :
  cover property (step && current && changed);

  // secondary-phase symbol timing
  c_epoch_move_secondary_grid :
  cover property (step && current && aligned && !histogram && move_epoch);
  c_symbols_both_streams :
  cover property (step && current && symbol_on == 2'b11);

endmodule
