interface rb_mem_wr_if;
  import rb_pkg::*;


  // staged word write
  logic                            valid;
  logic                            ready;
  mem_target_t                     target;
  logic        [WINDOW_ADDR_W-1:0] addr;
  logic        [  CODE_WORD_W-1:0] data;

  modport host(output valid, output target, output addr, output data, input ready);
  modport code(input valid, input target, input addr, input data, output ready);
endinterface
