package rb_dec_front_pkg;
  import rb_pkg::*;
  import rb_dec_pkg::*;

  localparam int unsigned FRONT_STATE_W = 192;
  localparam int unsigned FRONT_LEAD_W = DEC_PATTERN_LEN_W;

  typedef enum logic [1:0] {
    MODE_SEARCH  = 2'd0,
    MODE_CONFIRM = 2'd1,
    MODE_ALIGNED = 2'd2
  } front_mode_t;

  // a stream's state word, in the state RAM
  typedef struct packed {
    logic [FRONT_STATE_W-148:0] spare;
    logic [DEC_MEAN_W-1:0]      mean;
    logic [DEC_SYM_ADDR_W-1:0]  write_addr;
    logic [FRONT_LEAD_W-1:0]    lead;
    logic [DEC_PATTERN_MAX-1:0] hist;
    logic [DEC_FRAME_W-1:0]     pos;
    logic [DEC_SYM_ADDR_W-1:0]  start;
    logic                       skip;
    logic                       missed;
    logic                       pend_valid;
    logic [SCOUNT_W-1:0]        pend_index;
    logic [GEN_W-1:0]           pend_gen;
    logic                       pend_polarity;
  } front_state_t;

  // the fields that STREAM_STATUS shows, in flops
  typedef struct packed {
    front_mode_t                mode;
    logic                       inverted;
    logic [DEC_MISS_W-1:0]      miss;
    logic [DEC_FRAME_NUM_W-1:0] frame;
  } front_status_t;

endpackage
