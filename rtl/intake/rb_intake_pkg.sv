package rb_intake_pkg;

  // verilator lint_off UNUSEDPARAM

  // conditioning paths: L1, E5 or E5L, E5U
  localparam int unsigned N_PATHS = 3;
  localparam int unsigned PATH_L1 = 0;
  localparam int unsigned PATH_E5A = 1;
  localparam int unsigned PATH_E5B = 2;

  // working samples: 16-bit I and Q in 1/16 level
  localparam int unsigned WORK_W = 16;
  localparam int unsigned WORK_FRAC = 4;
  localparam int unsigned CHAIN_LATENCY = 6;

  // DC estimate in 2^-26 level
  localparam int unsigned DC_W = 32;
  localparam int unsigned DC_FRAC = 26;
  localparam int unsigned DC_READ_SHIFT = 15;

  // notch zero in 2^-14
  localparam int unsigned NOTCHES = 2;
  localparam int unsigned Z_W = 16;
  localparam int unsigned Z_FRAC = 14;
  localparam logic [Z_W-1:0] Z_PRESET_RESET = Z_W'('h4000);
  localparam int unsigned PRESET_COUNT_W = 8;

  // AGC histogram
  localparam int unsigned HIST_BINS = 8;
  localparam int unsigned BIN_W = 16;
  localparam int unsigned WINDOW_MIN_LOG2 = 6;
  localparam int unsigned WINDOW_MAX_STEP = 8;
  localparam int unsigned WINDOW_COUNT_W = 15;
  localparam int unsigned GAIN_W = 8;
  localparam logic [GAIN_W-1:0] GAIN_RESET = GAIN_W'('h80);

  // setting and status fields
  localparam int unsigned DC_SHIFT_W = 4;
  localparam int unsigned BLANK_THRESHOLD_W = 12;
  localparam int unsigned BLANK_HOLD_W = 8;
  localparam int unsigned NOTCH_MU_W = 5;
  localparam int unsigned NOTCH_R_W = 3;
  localparam int unsigned AGC_WINDOW_W = 4;
  localparam int unsigned AGC_BIN_W = 3;
  localparam int unsigned AGC_SHIFT_W = 4;
  localparam int unsigned AGC_TARGET_W = 16;
  localparam int unsigned REQUANT_SHIFT_W = 2;
  localparam int unsigned WINDOWS_W = 8;
  localparam int unsigned BLANKED_W = 32;
  localparam int unsigned DC_READ_W = 16;
  localparam int unsigned REQUANT_DROP_W = 5;

  typedef struct packed {
    logic [DC_SHIFT_W-1:0]                  dc_shift;
    logic                                   blank_en;
    logic [BLANK_THRESHOLD_W-1:0]           blank_threshold;
    logic [BLANK_HOLD_W-1:0]                blank_hold;
    logic [NOTCHES-1:0]                     notch_en;
    logic [NOTCHES-1:0]                     notch_freeze;
    logic [NOTCHES-1:0][NOTCH_MU_W-1:0]     notch_mu;
    logic [NOTCHES-1:0][NOTCH_R_W-1:0]      notch_r;
    logic [NOTCHES-1:0][Z_W-1:0]            preset_re;
    logic [NOTCHES-1:0][Z_W-1:0]            preset_im;
    logic [NOTCHES-1:0][PRESET_COUNT_W-1:0] preset_count;
    logic                                   agc_en;
    logic [AGC_WINDOW_W-1:0]                agc_window;
    logic [AGC_BIN_W-1:0]                   agc_bin;
    logic [AGC_SHIFT_W-1:0]                 agc_shift;
    logic [GAIN_W-1:0]                      agc_preset;
    logic [AGC_TARGET_W-1:0]                agc_target;
    logic [REQUANT_SHIFT_W-1:0]             requant_shift;
  } path_cfg_t;

  typedef struct packed {
    logic [HIST_BINS-1:0][BIN_W-1:0] hist;
    logic [WINDOWS_W-1:0]            windows;
    logic [GAIN_W-1:0]               gain;
    logic [BLANKED_W-1:0]            blanked;
    logic [NOTCHES-1:0][Z_W-1:0]     z_re;
    logic [NOTCHES-1:0][Z_W-1:0]     z_im;
    logic [DC_READ_W-1:0]            dc_i;
    logic [DC_READ_W-1:0]            dc_q;
  } path_status_t;

  localparam path_cfg_t PATH_CFG_RESET = '{
      preset_re: {NOTCHES{Z_PRESET_RESET}},
      agc_preset: GAIN_RESET,
      default: '0
  };

  // verilator lint_on UNUSEDPARAM

endpackage
