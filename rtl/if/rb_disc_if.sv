interface rb_disc_if;
  import rb_pkg::*;

  logic             valid;
  logic             ready;
  disc_t            disc;

  // start initialization
  logic             clear;
  logic  [CH_W-1:0] clear_ch;

  modport comb(output valid, output disc, input ready, input clear, input clear_ch);
  modport loop(input valid, input disc, output ready, output clear, output clear_ch);
  modport monitor(input valid, input ready, input disc, input clear, input clear_ch);
endinterface
