package rb_lane_pkg;

  import rb_pkg::*;

  // verilator lint_off UNUSEDPARAM
  // some constants serve the checker only

  // chip window per pass
  localparam int unsigned WINDOW_BEATS = 9;
  localparam int unsigned WINDOW_CHIPS = WINDOW_BEATS * CHIP_BEAT;
  localparam int unsigned CHIP_BEAT_LOG2 = $clog2(CHIP_BEAT);
  localparam int unsigned BEAT_CNT_W = 4;
  localparam int unsigned REL_W = 10;
  localparam int unsigned REL_MAX = (1 << REL_W) - 1;
  localparam int unsigned WINDOW_BACK = 2;
  // a group reads no window chip more than this past its own index, at the highest code rate
  localparam int unsigned GROUP_CHIP_REACH = WINDOW_BACK + (TAP_OFF_MAX >> TAP_OFF_FRAC) + 1;

  // per-sample phase arithmetic
  localparam int unsigned GROUPS = PASS_CYCLES;
  localparam int unsigned GROUP_IDX_W = 8;
  localparam int unsigned GROUPS_PER_WORD = WORD_SAMPLES / SAMPLES_PER_CYCLE;
  localparam int unsigned Q_HI_W = 10;
  localparam int unsigned OFF_LO_W = 10;
  localparam int unsigned OFF_HI_W = 3;
  localparam int unsigned N_PILOT_TAPS = 5;
  localparam int unsigned WIPED_W = 12;
  localparam int unsigned GROUP_SUM_W = WIPED_W + 2;
  localparam int unsigned SETUP_STEPS = 20;
  localparam int unsigned SETUP_STEP_W = 5;
  localparam int unsigned MUL_W = 16;
  localparam int unsigned PRODUCT_W = 2 * MUL_W;

  // slots, banks and indices
  localparam int unsigned N_SLOTS = LANE_JOBS;
  localparam int unsigned N_BANKS = 2;
  localparam int unsigned JOB_PASSES = 2;
  localparam int unsigned CODE_IDX_W = 2;
  localparam int unsigned SAMPLE_IDX_W = 2;
  localparam int unsigned WORD_GROUP_W = 3;
  localparam int unsigned WINDOW_IDX_W = 9;
  localparam int unsigned EARLY_LIMIT_W = 2;
  localparam int unsigned FRAC_TOP_W = 8;
  localparam int unsigned SYMBOL_W = FRAC_TOP_W + SYM_PER_CHIP_W;

  // in-phase and quadrature parts of a sum
  localparam int unsigned N_PARTS = 2;

  // verilator lint_on UNUSEDPARAM

  // per-job values formed by set-up
  typedef struct packed {
    logic [PHASE_W-1:0]                phi0_lo;
    logic [PHASE_W-1:0]                phi0_hi;
    logic [PHASE_W-1:0]                phi_rate_lo;
    logic [PHASE_W-1:0]                phi_rate_hi;
    logic [PHASE_W-1:0]                phi_rate3_lo;
    logic [PHASE_W-1:0]                phi_rate3_hi;
    logic [RATE_W-1:0]                 rate3;
    logic [PHASE_W-1:0]                theta_end;
    logic [CYCLES_W-1:0]               cycles_end;
    logic [CHIP_IDX_W-1:0]             idx_end;
    logic [CHIP_FRAC_W-1:0]            frac_end;
    logic                              wrap;
    logic                              boundary;
    logic                              aligned;
    logic [EPOCH_W-1:0]                epoch_end;
    logic [N_CODES-1:0][SEC_IDX_W-1:0] sec_start;
    logic [N_CODES-1:0][SEC_IDX_W-1:0] sec_end;
    logic [CHIP_IDX_W-1:0]             chip_start;
    logic [CHIP_IDX_W-1:0]             capture;
    logic [REL_W-1:0]                  wrap_limit;
    logic [EARLY_LIMIT_W-1:0]          early_limit;
  } lane_setup_t;

  // per-pass constants
  typedef struct packed {
    logic [PHASE_W-1:0]                        phi0;
    logic [SAMPLES_PER_CYCLE-1:0][PHASE_W-1:0] phi_step;
    logic [CHIP_FRAC_W-1:0]                    frac0;
    logic [SAMPLES_PER_CYCLE-1:0][RATE_W-1:0]  code_step;
    logic [SAMPLE_IDX_W-1:0]                   code_step4_hi;
    logic [N_PILOT_TAPS-1:0][OFF_LO_W-1:0]     off_lo;
    logic [N_PILOT_TAPS-1:0][OFF_HI_W-1:0]     off_hi;
    logic [REL_W-1:0]                          wrap_limit;
    logic [EARLY_LIMIT_W-1:0]                  early_limit;
    logic                                      boundary;
    logic                                      data_en;
    logic [SYM_PER_CHIP_W-1:0]                 sym_per_chip;
    logic                                      lobe;
    logic                                      slot;
    logic                                      job_last;
  } lane_pass_t;

  // window positions of a group's pilot taps
  typedef logic [SAMPLES_PER_CYCLE-1:0][N_PILOT_TAPS-1:0][REL_W-1:0] group_rel_t;

  // one pass's correlation result
  typedef logic signed [CHUNK_SUM_W-1:0] chunk_sum_t;
  typedef chunk_sum_t [N_TAPS-1:0][N_PARTS-1:0] pass_sums_t;

  typedef struct packed {
    pass_sums_t             pre;
    pass_sums_t             post;
    logic                   overrun_pre;
    logic                   overrun_post;
    logic                   overrun_any;
    logic                   wrap_seen;
    logic [CHUNK_LOG2-1:0]  wrap_offset;
    logic [CHIP_IDX_W-1:0]  wrap_idx;
    logic [CHIP_FRAC_W-1:0] wrap_frac;
  } pass_result_t;

endpackage
