interface rb_dump_if;
  import rb_pkg::*;

  logic  valid;
  logic  ready;
  dump_t dump;

  modport lane(output valid, output dump, input ready);
  modport comb(input valid, input dump, output ready);
endinterface
