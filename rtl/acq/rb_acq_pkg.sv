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

  // registers after the butterfly of each stage: out, table, products, sums, round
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

  // travels with every sample through the stages
  typedef struct packed {
    logic                live;
    frame_kind_t         kind;
    logic                inverse;
    logic [FFT_LOG2-1:0] mask;
  } fft_tag_t;

  // words of the delay line of a span, in samples
  function automatic int unsigned delay_word_samples(int unsigned span);
    if (span <= FLOP_SPAN_MAX) return 1;
    if (span == 256) return 2;
    return 8;
  endfunction

  // steps from the transform input to the input register of stage s
  function automatic int unsigned stage_latency(int unsigned stage);
    int unsigned total = 1;
    for (int unsigned index = 0; index < stage; index++) begin
      total += (FFT_HALF >> index) + STAGE_PIPE;
    end
    return total;
  endfunction

  // verilator lint_on UNUSEDPARAM

endpackage
