interface rb_init_if;
  import rb_pkg::*;

  // start initialization
  logic                     valid;
  logic                     ready;
  logic        [  CH_W-1:0] ch;
  logic        [ GEN_W-1:0] gen;
  logic signed [RATE_W-1:0] carr_rate;
  logic        [RATE_W-1:0] code_rate;

  modport sched(
      output valid,
      output ch,
      output gen,
      output carr_rate,
      output code_rate,
      input ready
  );
  modport loop(input valid, input ch, input gen, input carr_rate, input code_rate, output ready);
endinterface
