interface rb_record_if;
  import rb_pkg::*;

  // record burst, header first
  logic                  valid;
  logic                  ready;
  logic                  last;
  ring_id_t              ring;
  logic     [BEAT_W-1:0] data;

  modport source(output valid, output last, output ring, output data, input ready);
  modport sink(input valid, input last, input ring, input data, output ready);
endinterface
