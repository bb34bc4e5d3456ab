interface rb_writeback_if;
  import rb_pkg::*;

  logic       valid;
  logic       ready;
  writeback_t wb;

  modport lane(output valid, output wb, input ready);
  modport sched(input valid, input wb, output ready);
endinterface
