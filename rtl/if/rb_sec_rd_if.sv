interface rb_sec_rd_if;
  import rb_pkg::*;

  // one 256-bit word of a channel's secondary memory, answered two cycles after it is taken
  logic                   valid;
  logic                   ready;
  logic [       CH_W-1:0] ch;
  logic [ SEC_WORD_W-1:0] word;
  logic                   resp_valid;
  logic [CODE_WORD_W-1:0] resp_data;

  modport code(
      input valid,
      input ch,
      input word,
      output ready,
      output resp_valid,
      output resp_data
  );
  modport sync(
      output valid,
      output ch,
      output word,
      input ready,
      input resp_valid,
      input resp_data
  );
endinterface
