interface rb_group_if;
  import rb_pkg::*;

  logic   valid;
  logic   ready;
  group_t group;

  modport source(output valid, output group, input ready);
  modport sink(input valid, input group, output ready);
endinterface
