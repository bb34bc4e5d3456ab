interface rb_chan_status_if;
  import rb_pkg::*;

  // per-channel status lookup, answered the cycle after the request
  logic               req_valid;
  logic [   CH_W-1:0] req_ch;
  logic               resp_valid;
  logic               active;
  logic               busy;
  logic               update_pending;
  logic               commit_pending;
  logic               start_pending;
  logic [  GEN_W-1:0] gen;
  logic [CHUNK_W-1:0] next_chunk;

  modport host(
      output req_valid,
      output req_ch,
      input resp_valid,
      input active,
      input busy,
      input update_pending,
      input commit_pending,
      input start_pending,
      input gen,
      input next_chunk
  );
  modport sched(
      input req_valid,
      input req_ch,
      output resp_valid,
      output active,
      output busy,
      output update_pending,
      output commit_pending,
      output start_pending,
      output gen,
      output next_chunk
  );
endinterface
