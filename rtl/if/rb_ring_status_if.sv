interface rb_ring_status_if;
  import rb_pkg::*;

  // stream counts and origins
  logic     [N_STREAMS-1:0][SCOUNT_W-1:0] written;
  logic     [N_STREAMS-1:0][  TICK_W-1:0] origin;
  logic     [N_STREAMS-1:0]               running;
  logic     [  N_BANDS-1:0]               restart;
  e5_mode_t                               e5_mode;

  modport ring(output written, output origin, output running, output restart, output e5_mode);
  modport user(input written, input origin, input running, input restart, input e5_mode);
endinterface
