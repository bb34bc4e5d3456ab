package rb_sync_pkg;
  import rb_pkg::*;

  localparam int unsigned SEC_SCORE_W = SEC_WIN_COUNT_W;
  localparam int unsigned SEC_CODE_WORDS = SEC_BITS / CODE_WORD_W;

  // a complete window, from the update pipeline to the search engine
  typedef struct packed {
    logic [CH_W-1:0]            ch;
    logic [GEN_W-1:0]           gen;
    logic                       buffer;
    logic [SEC_IDX_W-1:0]       first;
    logic [SEC_IDX_W-1:0]       base;
    logic [SEC_LEN_W-1:0]       len;
    logic                       magnitude;
    logic [SEC_WIN_COUNT_W-1:0] window;
  } search_request_t;

  // a locked window, kept per channel until the pipeline applies it
  typedef struct packed {
    logic [GEN_W-1:0]       gen;
    logic [SEC_IDX_W-1:0]   hypothesis;
    logic [SEC_SCORE_W-1:0] best;
    logic [SEC_SCORE_W-1:0] second;
  } search_result_t;

endpackage
