package rb_acq_pkg;

  // verilator lint_off UNUSEDPARAM
  // some constants serve the checker and the testbench only

  // transform size and number format
  localparam int unsigned FFT_LOG2 = 13;
  localparam int unsigned FFT_POINTS = 1 << FFT_LOG2;
  localparam int unsigned FFT_HALF = FFT_POINTS / 2;
  localparam int unsigned FFT_W = 16;
  localparam int unsigned TWIDDLE_W = 16;
  localparam int unsigned TWIDDLE_FRAC = 15;
  localparam int unsigned TWIDDLE_INDEX_W = FFT_LOG2 - 1;

  // registers after each butterfly
  localparam int unsigned STAGE_PIPE = 5;

  // spans of at most this many samples are delay lines in flops
  localparam int unsigned FLOP_SPAN_MAX = 128;

  typedef struct packed {
    logic signed [FFT_W-1:0] im;
    logic signed [FFT_W-1:0] re;
  } cplx_t;

  typedef enum logic [1:0] {
    FRAME_IDLE    = 2'd0,
    FRAME_SIGNAL  = 2'd1,
    FRAME_REPLICA = 2'd2,
    FRAME_INVERSE = 2'd3
  } frame_kind_t;

  // per-sample tag
  typedef struct packed {
    logic                live;
    frame_kind_t         kind;
    logic                inverse;
    logic [FFT_LOG2-1:0] mask;
  } fft_tag_t;

  // delay line words of a span
  function automatic int unsigned delay_word_samples(int unsigned span);
    if (span <= FLOP_SPAN_MAX) return 1;
    if (span == 256) return 2;
    return 8;
  endfunction

  // latency to stage s
  function automatic int unsigned stage_latency(int unsigned stage);
    int unsigned total = 1;
    for (int unsigned index = 0; index < stage; index++) begin
      total += (FFT_HALF >> index) + STAGE_PIPE;
    end
    return total;
  endfunction

  // search limits and register fields
  localparam int unsigned WINDOW_LAGS = FFT_HALF;
  localparam int unsigned WINDOW_LOG2 = FFT_LOG2 - 1;
  localparam int unsigned SNAP_SAMPLES = 65536;
  localparam int unsigned SNAP_WORDS = SNAP_SAMPLES / 32;
  localparam int unsigned SNAP_WORD_W = 12;
  localparam int unsigned SNAP_INDEX_W = 26;
  localparam int unsigned PERIOD_W = 16;
  localparam int unsigned PERIODS_W = 5;
  localparam int unsigned BLOCKS_W = 5;
  localparam int unsigned HYP_W = 7;
  localparam int unsigned BIN_W = 8;
  localparam int unsigned WIN_W = 5;
  localparam int unsigned SEG_W = 9;
  localparam int unsigned CODE_LEN_W = 14;
  localparam int unsigned CODE_WORDS = 512;
  localparam int unsigned PATTERN_W = 64;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned POWER_SUM_W = 64;
  localparam int unsigned MIXED_W = 12;
  localparam int unsigned DECIM_SUM_W = 16;
  localparam int unsigned PEAKS = 4;
  localparam int signed REPLICA_LEVEL = 16384;
  localparam int unsigned ACQ_CYCLES_W = 32;
  localparam int unsigned DECIM_W = 4;
  localparam int unsigned SNAP_SHIFT_W = 4;
  localparam int unsigned SNAP_FREQ_W = 32;
  localparam int unsigned BIN_FREQ_W = 32;
  localparam int unsigned CELL_COUNT_W = 32;
  localparam int unsigned ACC_LANES = 8;
  localparam int unsigned ACC_LANE_W = 3;

  typedef struct packed {
    logic [$bits(rb_pkg::stream_t)-1:0] stream;
    logic [DECIM_W-1:0]                 decim;
    logic [SNAP_SHIFT_W-1:0]            shift;
    logic [SNAP_WORD_W-1:0]             words;
    logic [SNAP_FREQ_W-1:0]             freq;
    logic [rb_pkg::SLOT_W-1:0]          slot;
    logic [rb_pkg::SYM_PER_CHIP_W-1:0]  sym;
    logic [rb_pkg::CH_W-1:0]            ch;
    logic [CODE_LEN_W-1:0]              code_len;
    logic [PERIOD_W-1:0]                period;
    logic [rb_pkg::RATE_W-1:0]          code_rate;
    logic [rb_pkg::LFSR_W-1:0]          lfsr_a;
    logic [rb_pkg::LFSR_W-1:0]          lfsr_b;
    logic [PERIODS_W-1:0]               periods;
    logic [BLOCKS_W-1:0]                blocks;
    logic [HYP_W-1:0]                   hyps;
    logic [PATTERN_W-1:0]               pattern;
    logic [BIN_FREQ_W-1:0]              bin_first;
    logic [BIN_FREQ_W-1:0]              bin_step;
    logic [BIN_W-1:0]                   bin_count;
    logic [FFT_LOG2-1:0]                mask_signal;
    logic [FFT_LOG2-1:0]                mask_replica;
    logic [FFT_LOG2-1:0]                mask_inverse;
    logic [SHIFT_W-1:0]                 product_shift;
  } acq_cfg_t;

  // transform frame descriptor
  typedef struct packed {
    frame_kind_t      kind;
    logic             first_segment;
    logic             first_block;
    logic             last_block;
    logic             last_frame;
    logic [WIN_W-1:0] window;
    logic [BIN_W-1:0] bin;
    logic [HYP_W-1:0] hyp;
  } frame_t;

  // one searched cell
  typedef struct packed {
    logic                valid;
    logic                pad;
    logic [HYP_W-2:0]    hyp;
    logic [BIN_W-1:0]    bin;
    logic [PERIOD_W-1:0] tau;
    logic [POWER_W-1:0]  power;
  } peak_t;

  function automatic logic [FFT_LOG2-1:0] bitrev13(input logic [FFT_LOG2-1:0] value);
    logic [FFT_LOG2-1:0] result;
    for (int index = 0; index < int'(FFT_LOG2); index++) result[index] = value[FFT_LOG2-1-index];
    return result;
  endfunction

  // verilator lint_on UNUSEDPARAM

endpackage
