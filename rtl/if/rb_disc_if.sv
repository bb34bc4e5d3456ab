interface rb_disc_if;
  import rb_pkg::*;

  logic  valid;
  logic  ready;
  disc_t disc;

  modport comb(output valid, output disc, input ready);
  modport loop(input valid, input disc, output ready);
endinterface
