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

  // update pipeline
  localparam int unsigned SYNC_BINS = 32;
  localparam int unsigned SYNC_BIN_W = 5;
  localparam int unsigned SYNC_TOTAL_W = 8;
  localparam int unsigned SYNC_POS_W = 5;
  localparam int unsigned SYNC_LEN_W = SYM_LEN_W + 1;
  localparam int unsigned SYNC_HIST_W = SYNC_BINS * SYNC_BIN_W;
  localparam int unsigned SYNC_ADVANCE_W = EPOCH_W + 1;
  localparam int unsigned SYNC_DATA_POS_W = SEC_IDX_W + 1;
  localparam int unsigned SYNC_STATE_W = 320;

  typedef logic signed [SYM_SUM_W-1:0] sym_sum_t;

  // the synchronization fields of a channel's configuration, as the unit keeps them
  typedef struct packed {
    sym_mode_t            mode;
    logic [SYM_LEN_W-1:0] len0;
    logic                 lobes;
    logic                 out;
    logic                 sec_search;
    logic [SYM_LEN_W-1:0] len1;
    logic                 quad;
    logic [SYM_WIN_W-1:0] bit_win;
    logic [SEC_WIN_W-1:0] sec_win;
  } sync_settings_t;

  // a discriminator set as the pipeline needs it
  typedef struct packed {
    logic [CH_W-1:0]                   ch;
    logic [GEN_W-1:0]                  gen;
    logic [SCOUNT_W-1:0]               index;
    logic                              split;
    logic                              sync_applied;
    sync_settings_t                    settings;
    logic                              data_en;
    logic [N_LOBES-1:0][SEC_IDX_W-1:0] data_idx;
    logic [EPOCH_W-1:0]                int_len;
    logic [SEC_IDX_W-1:0]              sec_base;
    logic [SEC_LEN_W-1:0]              sec_len;
    logic [SEC_IDX_W-1:0]              sec_idx;
    logic                              four_quad;
    logic signed [DISC_W-1:0]          sym_p;
    logic signed [DISC_W-1:0]          sym_dp;
    logic signed [DISC_W-1:0]          sym_p0;
    logic signed [DISC_W-1:0]          sym_dp0;
    logic signed [DISC_W-1:0]          sym_dp1;
  } sync_set_t;

  // window of the secondary search
  typedef struct packed {
    logic                       open;
    logic [SEC_WIN_COUNT_W-1:0] count;
    logic [SEC_IDX_W-1:0]       first;
    logic [SEC_IDX_W-1:0]       next;
  } sync_window_t;

  // symbol sums, sharing the histogram's bits once the histogram is done with them
  localparam int unsigned SYNC_SUMS_W = 3 * SYM_SUM_W + SCOUNT_W + 2;

  typedef struct packed {
    logic [SYNC_HIST_W-SYNC_SUMS_W-1:0] spare;
    logic                               open1;
    logic                               open0;
    logic [SCOUNT_W-1:0]                first1;
    sym_sum_t                           data1;
    sym_sum_t                           data0;
    sym_sum_t                           pilot;
  } sync_sums_t;

  // per-channel state word
  typedef struct packed {
    logic [SYNC_HIST_W-1:0]  shared;
    logic [SCOUNT_W-1:0]     first0;
    logic [SYNC_TOTAL_W-1:0] total;
    logic [SYNC_POS_W-1:0]   pos;
    logic                    prev_sign;
    logic                    prev_valid;
    logic                    bit_locked;
    sync_window_t            window;
    logic                    sec_locked;
    logic [SYNC_POS_W-1:0]   delta;
    logic                    moving;
    logic [SEQ_W-1:0]        seq;
    sync_settings_t          settings;
    logic                    configured;
    logic [GEN_W-1:0]        gen;
  } sync_state_t;

  // what one update leaves for the record port and the symbol link
  typedef struct packed {
    logic [SEC_IDX_W-1:0]  sec_idx;
    logic                  polarity;
    logic [SCOUNT_W-1:0]   index;
    sym_sum_t              value;
    sym_sum_t              pilot;
    sym_sum_t              data;
    logic [SYNC_LEN_W-1:0] len;
  } sync_symbol_t;

  typedef struct packed {
    logic                       sec;
    logic [SYNC_POS_W-1:0]      pos;
    logic [SYNC_BIN_W-1:0]      bin;
    logic [SYNC_TOTAL_W-1:0]    total;
    search_result_t             result;
    logic [SEC_LEN_W-1:0]       len;
    logic [SEC_WIN_COUNT_W-1:0] window;
  } sync_event_t;

  typedef struct packed {
    logic [CH_W-1:0]            ch;
    logic [GEN_W-1:0]           gen;
    logic [SCOUNT_W-1:0]        index;
    logic [SEQ_W-1:0]           seq;
    logic                       locked;
    logic                       flush;
    logic                       event_on;
    sync_event_t                event_data;
    logic [N_LOBES-1:0]         symbol_on;
    logic [N_LOBES-1:0]         record_on;
    sync_symbol_t [N_LOBES-1:0] symbol;
  } sync_output_t;

endpackage
