interface rb_sym_if;
  import rb_pkg::*;

  // symbols and flush items in order; the sink takes one every cycle and never stalls
  logic      valid;
  sym_item_t item;

  modport source(output valid, output item);
  modport sink(input valid, input item);
  modport monitor(input valid, input item);
endinterface
