interface rb_nco_update_if;
  import rb_pkg::*;

  logic        valid;
  logic        ready;
  nco_update_t update;

  modport loop(output valid, output update, input ready);
  modport sched(input valid, input update, output ready);
endinterface
