package rb_pkg;

  // verilator lint_off UNUSEDPARAM
  // package constants serve every build, and no single build uses all of them

  // build limits
  localparam int unsigned MAX_LANES = 8;
  localparam int unsigned MAX_CHANNELS = 128;
  localparam int unsigned CH_W = 7;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned GEN_W = 2;
  localparam int unsigned SEQ_W = 16;

  // receiver time
  localparam int unsigned TICK_W = 64;
  localparam int unsigned TICK_LO_W = 32;

  // samples: two's complement code c, level 2c+1
  localparam int unsigned SAMPLE_W = 4;
  localparam int unsigned CSAMPLE_W = 2 * SAMPLE_W;
  localparam int unsigned LEVEL_W = SAMPLE_W + 1;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } csample_t;

  // streams
  typedef enum logic [1:0] {
    STREAM_L1  = 2'd0,
    STREAM_E5  = 2'd1,
    STREAM_E5L = 2'd2,
    STREAM_E5U = 2'd3
  } stream_t;

  localparam int unsigned N_STREAMS = 4;
  localparam int unsigned N_BANDS = 2;

  typedef enum logic {
    BAND_L1 = 1'b0,
    BAND_E5 = 1'b1
  } band_t;

  typedef enum logic {
    E5_FULL_BAND = 1'b0,
    E5_SIDEBAND  = 1'b1
  } e5_mode_t;

  // intake groups
  localparam int unsigned GROUP_SAMPLES = 8;
  localparam int unsigned GROUP_W = GROUP_SAMPLES * CSAMPLE_W;

  typedef struct packed {
    logic               restart;
    stream_t            stream;
    logic [TICK_W-1:0]  tick;
    logic [GROUP_W-1:0] samples;
  } group_t;

  // ring geometry
  localparam int unsigned RING_WORD_W = 256;
  localparam int unsigned WORD_SAMPLES = RING_WORD_W / CSAMPLE_W;
  localparam int unsigned WORD_SAMPLES_LOG2 = 5;
  localparam int unsigned RING_SAMPLES = 16384;
  localparam int unsigned RING_WORDS = RING_SAMPLES / WORD_SAMPLES;
  localparam int unsigned RING_ADDR_W = 9;
  localparam int unsigned RING_MACRO_DEPTH = 256;

  // stream sample count
  localparam int unsigned SCOUNT_W = 42;
  localparam int unsigned WPOS_W = SCOUNT_W - WORD_SAMPLES_LOG2;

  // chunks
  localparam int unsigned CHUNK_SAMPLES = 1024;
  localparam int unsigned CHUNK_LOG2 = 10;
  localparam int unsigned CHUNK_WORDS = CHUNK_SAMPLES / WORD_SAMPLES;
  localparam int unsigned CHUNK_W = SCOUNT_W - CHUNK_LOG2;
  localparam int unsigned SAMPLES_PER_CYCLE = 4;
  localparam int unsigned PASS_CYCLES = CHUNK_SAMPLES / SAMPLES_PER_CYCLE;
  localparam int unsigned START_WINDOW_LOG2 = 20;

  // deadlines in core cycles
  localparam int unsigned WORST_JOB_CYCLES = 544;
  localparam int unsigned DEADLINE_L1_CYCLES = 122880;
  localparam int unsigned DEADLINE_E5_CYCLES = 61440;

  // deadlines in samples of the chunk's own stream, 75% of its ring depth
  localparam int unsigned DEADLINE_FULL_SAMPLES = 12288;
  localparam int unsigned DEADLINE_SIDEBAND_SAMPLES = 6144;

  // NCOs
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned CYCLES_W = 32;
  localparam int unsigned CHIP_IDX_W = 14;
  localparam int unsigned CHIP_FRAC_W = 32;
  localparam int unsigned RATE_W = 32;

  localparam int unsigned DISC_W = 16;

  // loop configuration fields
  localparam int unsigned LOOP_GAIN_W = 16;
  localparam int unsigned LOOP_GAIN_SHIFT_W = 5;
  localparam int unsigned LOOP_GAIN_MANTISSA_W = LOOP_GAIN_W - LOOP_GAIN_SHIFT_W;

  typedef struct packed {
    logic [LOOP_GAIN_SHIFT_W-1:0]    shift;
    logic [LOOP_GAIN_MANTISSA_W-1:0] mantissa;
  } loop_gain_t;

  localparam int unsigned MS_LOG2_W = 4;
  localparam int unsigned CN0_W = 16;
  localparam int unsigned CN0_THRESHOLD_W = 8;
  localparam int unsigned IF_RATE_W = 48;
  localparam int unsigned LOBE_RATIO_W = 16;
  localparam int unsigned LOBE_RATIO_FRAC = 11;
  localparam int unsigned TAP_OFF_W = 12;
  localparam int unsigned TAP_OFF_FRAC = 10;
  localparam int unsigned TAP_OFF_MAX = 2048;
  localparam int unsigned ALTBOC_EL_OFF_MAX = 168;
  localparam int unsigned SYM_PER_CHIP_W = 4;
  localparam int unsigned MIN_CODE_LEN = 511;

  // wipeoff table
  localparam int unsigned TRIG_PHASES_LOG2 = 6;
  localparam int unsigned TRIG_W = 6;
  localparam int signed TRIG_AMPLITUDE = 31;

  // wipeoff table, round(31 cos) and round(31 sin) at the centre of each of 64 phases;
  // the lanes and the acquisition mixers share it
  function automatic logic [TRIG_W-1:0] trig_quarter(input logic [3:0] step);
    unique case (step)
      4'd0: return 6'd31;
      4'd1: return 6'd31;
      4'd2: return 6'd30;
      4'd3: return 6'd29;
      4'd4: return 6'd28;
      4'd5: return 6'd27;
      4'd6: return 6'd25;
      4'd7: return 6'd23;
      4'd8: return 6'd21;
      4'd9: return 6'd18;
      4'd10: return 6'd16;
      4'd11: return 6'd13;
      4'd12: return 6'd10;
      4'd13: return 6'd8;
      4'd14: return 6'd5;
      default: return 6'd2;
    endcase
  endfunction

  function automatic logic [2*TRIG_W-1:0] trig(input logic [TRIG_PHASES_LOG2-1:0] phase);
    logic [TRIG_W-1:0] near;
    logic [TRIG_W-1:0] far;
    near = trig_quarter(phase[3:0]);
    far  = trig_quarter(~phase[3:0]);
    unique case (phase[5:4])
      2'd0: return {near, far};
      2'd1: return {-far, near};
      2'd2: return {-near, -far};
      default: return {far, -near};
    endcase
  endfunction

  // correlator taps
  typedef enum logic [2:0] {
    TAP_VE = 3'd0,
    TAP_E  = 3'd1,
    TAP_P  = 3'd2,
    TAP_L  = 3'd3,
    TAP_VL = 3'd4,
    TAP_DP = 3'd5
  } tap_t;

  localparam int unsigned N_TAPS = 6;
  localparam int unsigned N_LOBES = 2;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned CHUNK_SUM_W = 22;

  typedef struct packed {
    logic signed [SUM_W-1:0] q;
    logic signed [SUM_W-1:0] i;
  } csum_t;

  typedef csum_t [N_TAPS-1:0] tap_sums_t;
  typedef tap_sums_t [N_LOBES-1:0] lobe_sums_t;

  // epochs and secondary codes
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned SEC_IDX_W = 11;
  localparam int unsigned SEC_LEN_W = 12;
  localparam int unsigned SEC_BITS = 2048;
  localparam int unsigned SEC_OFFSET_W = 5;
  localparam int unsigned SEC_WORD_W = 3;

  // bit synchronization settings
  localparam int unsigned SYNC_EPOCHS_W = 6;
  localparam int unsigned SYNC_WIN_W = 5;
  localparam int unsigned SYNC_MAX_EPOCHS = 32;
  localparam int unsigned N_CODES = 4;

  // per-channel code index
  typedef enum logic [1:0] {
    CODE_LOBE0_PILOT = 2'd0,
    CODE_LOBE0_DATA  = 2'd1,
    CODE_LOBE1_PILOT = 2'd2,
    CODE_LOBE1_DATA  = 2'd3
  } code_sel_t;

  // code generation
  localparam int unsigned CODE_SLOTS = 64;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned CODE_RAM_BITS = 1048576;
  localparam int unsigned CODE_ADDR_W = 20;
  localparam int unsigned CODE_BANKS = 16;
  localparam int unsigned CODE_WORD_W = 256;
  localparam int unsigned LFSR_W = 14;
  localparam int unsigned CHIP_BEAT = 32;

  typedef enum logic {
    CODE_SRC_RAM  = 1'b0,
    CODE_SRC_LFSR = 1'b1
  } code_src_t;

  typedef struct packed {
    code_src_t              source;
    logic [CODE_ADDR_W-1:0] ram_base;
    logic [CHIP_IDX_W-1:0]  length;
    logic [3:0]             lfsr_len_a;
    logic [3:0]             lfsr_len_b;
    logic [LFSR_W-1:0]      taps_a;
    logic [LFSR_W-1:0]      taps_b;
    logic [LFSR_W-1:0]      init_a;
    logic [LFSR_W-1:0]      init_b;
    logic [LFSR_W-1:0]      out_a;
    logic [LFSR_W-1:0]      out_b;
    logic [CHIP_IDX_W-1:0]  short_len_a;
  } code_slot_t;

  typedef struct packed {
    logic [LFSR_W-1:0] b;
    logic [LFSR_W-1:0] a;
  } lfsr_state_t;

  // symbol synchronization settings of a channel, part of its configuration
  localparam int unsigned SYM_LEN_W = 5;
  localparam int unsigned SYM_WIN_W = 4;
  localparam int unsigned SEC_WIN_W = 4;
  localparam int unsigned SEC_WIN_UNIT = 16;
  localparam int unsigned SEC_WIN_MAX = 256;
  localparam int unsigned SEC_WIN_COUNT_W = 9;
  localparam int unsigned SYM_SUM_W = 24;
  localparam int unsigned SYNC_TOL_W = 8;

  typedef enum logic [1:0] {
    SYM_OFF       = 2'd0,
    SYM_HISTOGRAM = 2'd1,
    SYM_SECONDARY = 2'd2
  } sym_mode_t;

  // CFG3 bits 31:14
  typedef struct packed {
    logic [1:0]           pad;
    logic                 quad;
    logic [SYM_LEN_W-1:0] len1;
    logic                 sec_search;
    logic                 out;
    logic                 lobes;
    logic [SYM_LEN_W-1:0] len0;
    sym_mode_t            mode;
  } sym_cfg_t;

  // channel configuration, written only by commits (context words 0 and 1);
  // register CFGk holds bits 32k+31..32k, and no field crosses a register
  typedef struct packed {
    logic                    follow;
    logic [2:0]              pad;
    logic [SEC_LEN_W-1:0]    len;
    logic [SEC_OFFSET_W-1:0] offset;
    logic [SEC_IDX_W-1:0]    base;
  } sec_cfg_t;

  typedef struct packed {
    sec_cfg_t [N_CODES-1:0]    sec;
    sym_cfg_t                  sym;
    logic [SLOT_W-1:0]         data_slot1;
    logic [1:0]                pad_slot_c;
    logic [SLOT_W-1:0]         data_slot0;
    logic [1:0]                pad_slot_b;
    logic [SLOT_W-1:0]         pilot_slot1;
    logic [1:0]                pad_slot_a;
    logic [SLOT_W-1:0]         pilot_slot0;
    logic [LOBE_RATIO_W-1:0]   lobe_ratio;
    logic [SEC_WIN_W-1:0]      sec_win;
    logic [TAP_OFF_W-1:0]      vel_off;
    logic [SYM_WIN_W-1:0]      bit_win;
    logic [TAP_OFF_W-1:0]      el_off;
    logic [1:0]                pad_mode;
    logic [CHIP_IDX_W-1:0]     code_len;
    logic [EPOCH_W-1:0]        int_len;
    logic [SYM_PER_CHIP_W-1:0] sym_per_chip;
    logic                      data_en;
    logic                      altboc;
    logic                      sideband_sel;
    logic                      split;
  } lane_cfg_t;

  typedef enum logic {
    DLL_NEMLP = 1'b0,
    DLL_DOT   = 1'b1
  } dll_type_t;

  typedef enum logic {
    PLL_COSTAS    = 1'b0,
    PLL_FOUR_QUAD = 1'b1
  } pll_type_t;

  typedef struct packed {
    logic [LOOP_GAIN_W-1:0]     dll_k2;
    logic [15:0]                sc_half_period;
    logic [LOOP_GAIN_W-1:0]     sdll_k1;
    logic [15:0]                pli_threshold;
    logic [RATE_W-1:0]          carrier_to_code;
    logic [RATE_W-1:0]          code_rate_nominal;
    logic [LOOP_GAIN_W-1:0]     dll_k1;
    logic [LOOP_GAIN_W-1:0]     fll_k2;
    logic [LOOP_GAIN_W-1:0]     fll_k1;
    logic [LOOP_GAIN_W-1:0]     pll_k3;
    logic [LOOP_GAIN_W-1:0]     pll_k2;
    logic [LOOP_GAIN_W-1:0]     pll_k1;
    logic [15:0]                lobe_phase;
    logic [CN0_THRESHOLD_W-1:0] cn0_threshold;
    logic [MS_LOG2_W-1:0]       dump_ms_log2;
    logic                       loop_closed;
    pll_type_t                  pll_type;
    logic                       dll_norm;
    dll_type_t                  dll_type;
  } loop_cfg_t;

  typedef struct packed {
    loop_cfg_t loop;
    lane_cfg_t lane;
  } chan_cfg_t;

  localparam int unsigned CFG_WORDS = 16;

  // dynamic state, context word 2
  typedef struct packed {
    logic [88:0]                       reserved;
    logic                              sync_pending;
    logic                              sync_toggle;
    logic                              overrun;
    logic [N_LOBES-1:0]                saturated;
    logic [N_CODES-1:0][SEC_IDX_W-1:0] sec_idx;
    logic [EPOCH_W-1:0]                epoch;
    logic [CHIP_FRAC_W-1:0]            code_frac;
    logic [CHIP_IDX_W-1:0]             code_idx;
    logic [CYCLES_W-1:0]               carr_cycles;
    logic [PHASE_W-1:0]                carr_phase;
  } nco_state_t;

  // context word 6 holds the LFSR states, words 3 to 5 the partial sums
  typedef lfsr_state_t [N_CODES-1:0] lfsr_states_t;

  typedef struct packed {
    lfsr_states_t lfsr;
    lobe_sums_t   sums;
    nco_state_t   nco;
  } dyn_state_t;

  // loop modes
  typedef enum logic [2:0] {
    MODE_OPEN       = 3'd0,
    MODE_CODE_ONLY  = 3'd1,
    MODE_FLL        = 3'd2,
    MODE_PLL        = 3'd3,
    MODE_SUBCARRIER = 3'd4,
    MODE_COAST      = 3'd5
  } loop_mode_t;

  localparam int unsigned SC_OFFSET_W = 32;

  // loop-owned word: rates, subcarrier-delay offset, mode, sync corrections
  typedef struct packed {
    logic [N_CODES-1:0][SEC_LEN_W-1:0] sec_delta;
    logic signed [EPOCH_W-1:0]         epoch_delta;
    logic                              sync_toggle;
    loop_mode_t                        mode;
    // subcarrier-delay offset, unit 2^-32 chip, added to the code phase for the fine delay
    logic signed [SC_OFFSET_W-1:0]     sc_offset;
    logic [RATE_W-1:0]                 code_rate;
    logic signed [RATE_W-1:0]          carr_rate;
  } nco_ctl_t;

  // per-channel loop state, one word of the loop's state RAM
  localparam int unsigned LOOP_COUNT_W = 16;
  localparam int unsigned LOOP_ACC_W = 48;
  localparam int unsigned SP_EVENTS_W = 4;
  localparam int unsigned SP_STEPS_W = 8;

  // loop update step
  localparam int unsigned LOOP_STEP_W = 5;
  typedef logic [LOOP_STEP_W-1:0] loop_step_t;

  typedef struct packed {
    logic [SP_STEPS_W-1:0]        sp_steps;
    logic [SP_EVENTS_W-1:0]       sp_events;
    logic [LOOP_COUNT_W-1:0]      count;
    logic                         cf_valid;
    logic signed [DISC_W-1:0]     cf;
    logic signed [RATE_W-1:0]     aid_prev;
    logic                         aid_on;
    loop_mode_t                   mode;
    logic [GEN_W-1:0]             gen;
    logic signed [LOOP_ACC_W-1:0] w;
    logic signed [LOOP_ACC_W-1:0] a;
  } loop_state_t;

  // global loop registers, sampled by each update when its set is taken
  typedef struct packed {
    logic [31:0]             aid_limit;
    logic [14:0]             sp_threshold;
    logic [3:0]              sp_limit;
    logic [LOOP_COUNT_W-1:0] pll_grace;
    logic [LOOP_COUNT_W-1:0] coast_timeout;
    logic [LOOP_COUNT_W-1:0] flock_dumps;
    logic [15:0]             flock_threshold;
    logic [LOOP_COUNT_W-1:0] settle_dumps;
    logic [15:0]             settle_threshold;
  } loop_limits_t;

  // scheduler to lane
  typedef struct packed {
    logic [CH_W-1:0]      ch;
    logic [GEN_W-1:0]     gen;
    band_t                band;
    e5_mode_t             e5_mode;
    logic [CHUNK_W-1:0]   chunk;
    logic                 first;
    logic [IF_RATE_W-1:0] if_rate_lo;
    logic [IF_RATE_W-1:0] if_rate_hi;
    chan_cfg_t            cfg;
    nco_ctl_t             ctl;
    dyn_state_t           dyn;
  } job_t;

  // lane to scheduler
  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic [GEN_W-1:0]   gen;
    logic [CHUNK_W-1:0] chunk;
    logic               boundary;
    logic               overrun;
    dyn_state_t         dyn;
  } writeback_t;

  // lane to combiner
  typedef struct packed {
    logic [CH_W-1:0]                   ch;
    logic [GEN_W-1:0]                  gen;
    logic [CHUNK_W-1:0]                chunk;
    logic [CHUNK_LOG2-1:0]             offset;
    logic                              split;
    logic [N_LOBES-1:0]                saturated;
    logic                              overrun;
    logic                              sync_applied;
    sym_cfg_t                          sym;
    logic [SYM_WIN_W-1:0]              bit_win;
    logic [SEC_WIN_W-1:0]              sec_win;
    logic                              data_en;
    logic [N_LOBES-1:0]                data_sec;
    logic [LOBE_RATIO_W-1:0]           lobe_ratio;
    logic [EPOCH_W-1:0]                int_len;
    logic [SEC_IDX_W-1:0]              sec_base;
    logic [SEC_LEN_W-1:0]              sec_len;
    logic [N_CODES-1:0][SEC_IDX_W-1:0] sec_idx;
    logic [CHIP_IDX_W-1:0]             code_idx;
    logic [CHIP_FRAC_W-1:0]            code_frac;
    nco_ctl_t                          ctl;
    loop_cfg_t                         cfg;
    lobe_sums_t                        sums;
  } dump_t;

  // combiner to loop
  localparam int unsigned ANGLE_W = 16;

  // block-scaled operands of the discriminators, and the combiner pipeline's state access
  localparam int unsigned COMB_SCALED_W = 16;
  localparam int unsigned COMB_SYNC_EPOCHS_W = 6;
  localparam int unsigned COMB_SYNC_WIN_W = 5;
  localparam int unsigned COMB_STAGE_READ = 20;
  localparam int unsigned COMB_STAGE_WRITE = 34;

  // COMB_CN0 register fields
  localparam int unsigned CN0_AVG_W = 4;
  localparam int unsigned CN0_AVG_MIN = 1;
  localparam int unsigned CN0_AVG_MAX = 10;
  localparam logic [CN0_AVG_W-1:0] CN0_AVG_RESET = 4'd4;

  typedef struct packed {
    logic [CN0_THRESHOLD_W-1:0] hysteresis;
    logic [CN0_AVG_W-1:0]       avg_log2;
  } cn0_ctl_t;

  // per-channel C/N0 block sums
  localparam int unsigned CN0_POWER_W = 22;
  localparam int unsigned CN0_SQUARE_W = 2 * CN0_POWER_W;
  localparam int unsigned CN0_SUM_W = CN0_POWER_W + CN0_AVG_MAX;
  localparam int unsigned CN0_SQUARE_SUM_W = CN0_SQUARE_W + CN0_AVG_MAX;
  localparam int unsigned CN0_BLOCK_W = CN0_AVG_MAX + 1;
  localparam int unsigned CN0_SHORT_LOG2 = 4;
  localparam int unsigned CN0_SHORT_SUM_W = CN0_POWER_W + CN0_SHORT_LOG2;
  localparam int unsigned CN0_SHORT_SQUARE_SUM_W = CN0_SQUARE_W + CN0_SHORT_LOG2;

  typedef struct packed {
    logic                              lock;
    logic [CN0_W-1:0]                  estimate;
    logic [CN0_AVG_W-1:0]              avg_log2;
    logic [CN0_BLOCK_W-1:0]            dumps;
    logic [CN0_SHORT_SQUARE_SUM_W-1:0] short_square_total;
    logic [CN0_SHORT_SUM_W-1:0]        short_total;
    logic [CN0_SQUARE_SUM_W-1:0]       square_total;
    logic [CN0_SUM_W-1:0]              total;
  } cn0_block_t;

  // base-2 logarithms with 12 fraction bits: log2(1 + i/16) and log2(1 + 2^(-j/2))
  localparam int unsigned CN0_LOG_FRAC_W = 12;
  localparam int unsigned CN0_LOG_ENTRY_W = CN0_LOG_FRAC_W + 1;
  localparam int unsigned CN0_LOG_STEPS = 16;
  localparam int unsigned CN0_GAUSS_STEPS = 32;

  localparam logic [CN0_LOG_ENTRY_W-1:0] CN0_LOG_TABLE[CN0_LOG_STEPS+1] = '{
      13'd0,
      13'd358,
      13'd696,
      13'd1016,
      13'd1319,
      13'd1607,
      13'd1882,
      13'd2145,
      13'd2396,
      13'd2637,
      13'd2869,
      13'd3092,
      13'd3307,
      13'd3514,
      13'd3715,
      13'd3908,
      13'd4096
  };

  localparam logic [CN0_LOG_ENTRY_W-1:0] CN0_GAUSS_TABLE[CN0_GAUSS_STEPS+1] = '{
      13'd4096,
      13'd3160,
      13'd2396,
      13'd1789,
      13'd1319,
      13'd962,
      13'd696,
      13'd501,
      13'd358,
      13'd256,
      13'd182,
      13'd129,
      13'd92,
      13'd65,
      13'd46,
      13'd33,
      13'd23,
      13'd16,
      13'd12,
      13'd8,
      13'd6,
      13'd4,
      13'd3,
      13'd2,
      13'd1,
      13'd1,
      13'd1,
      13'd1,
      13'd0,
      13'd0,
      13'd0,
      13'd0,
      13'd0
  };
  localparam int unsigned CORDIC_STEPS = 16;

  // atan(2^-i) in binary angle units, rounded to nearest, for both CORDICs of the combiner
  localparam logic [ANGLE_W-1:0] CORDIC_ATAN[CORDIC_STEPS] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1,
      16'd1,
      16'd0
  };

  // sp_disc: lobe-power early-minus-late of the very-early and very-late taps, Q1.15;
  // sym_p, sym_dp: in-phase prompt and data prompt (coherent split prompt for split lobes),
  // shifted right by 9 + dump_ms_log2 and saturated; sym_p0: lobe 0's own term of the
  // split prompt (sym_p for a single lobe), sym_dp0, sym_dp1: each lobe's own term of the
  // split data prompt (sym_dp and 0 for a single lobe), shifted right by 10 + dump_ms_log2
  // and saturated; sync_applied, int_len,
  // the synchronization settings, the lobe 0 pilot secondary code (base, length, index of
  // the integrated epoch) and each lobe's data index from the dump
  typedef struct packed {
    logic [CH_W-1:0]                   ch;
    logic [GEN_W-1:0]                  gen;
    logic [CHUNK_W-1:0]                chunk;
    logic [CHUNK_LOG2-1:0]             offset;
    logic                              split;
    logic                              sync_applied;
    sym_cfg_t                          sym;
    logic [SYM_WIN_W-1:0]              bit_win;
    logic [SEC_WIN_W-1:0]              sec_win;
    logic                              data_en;
    logic [N_LOBES-1:0][SEC_IDX_W-1:0] data_idx;
    logic [EPOCH_W-1:0]                int_len;
    logic [SEC_IDX_W-1:0]              sec_base;
    logic [SEC_LEN_W-1:0]              sec_len;
    logic [SEC_IDX_W-1:0]              sec_idx;
    logic                              null_disc;
    logic                              prev_valid;
    logic                              code_lock;
    logic                              phase_lock;
    logic [CN0_W-1:0]                  cn0;
    logic signed [DISC_W-1:0]          sym_dp1;
    logic signed [DISC_W-1:0]          sym_dp0;
    logic signed [DISC_W-1:0]          sym_p0;
    logic signed [DISC_W-1:0]          sym_dp;
    logic signed [DISC_W-1:0]          sym_p;
    logic signed [DISC_W-1:0]          sp_disc;
    logic signed [DISC_W-1:0]          sc_disc;
    logic signed [DISC_W-1:0]          code_disc;
    logic signed [DISC_W-1:0]          fll_disc;
    logic signed [DISC_W-1:0]          pll_disc;
    nco_ctl_t                          ctl;
    loop_cfg_t                         cfg;
  } disc_t;

  // combiner operands, rotated lobe values at the scale of the sums
  localparam int unsigned COMB_OP_W = 34;
  localparam int unsigned COMB_SHIFT_W = 5;
  localparam int unsigned COMB_PRODUCT_W = 2 * COMB_SCALED_W;
  localparam int unsigned COMB_PAIR_W = COMB_PRODUCT_W + 2;
  localparam int unsigned COMB_NUM_W = COMB_PAIR_W + 1;

  typedef struct packed {
    logic signed [COMB_OP_W-1:0] q;
    logic signed [COMB_OP_W-1:0] i;
  } comb_op_t;

  // symbol link from synchronization to the decoder, one item a cycle at most;
  // a flush item carries only ch and gen
  typedef struct packed {
    logic                        flush;
    logic [CH_W-1:0]             ch;
    logic [GEN_W-1:0]            gen;
    logic                        lobe;
    logic                        polarity;
    logic [SEC_IDX_W-1:0]        sec_idx;
    logic [SCOUNT_W-1:0]         index;
    logic signed [SYM_SUM_W-1:0] value;
  } sym_item_t;

  // loop to scheduler
  typedef struct packed {
    logic [CH_W-1:0]  ch;
    logic [GEN_W-1:0] gen;
    logic             write;
    nco_ctl_t         ctl;
  } nco_update_t;

  // start command, from the host through the loop's start initialization
  typedef struct packed {
    logic [CH_W-1:0]          ch;
    logic [CHUNK_W-1:0]       chunk;
    logic signed [RATE_W-1:0] carr_rate;
    logic [RATE_W-1:0]        code_rate;
    nco_state_t               nco;
    lfsr_states_t             lfsr;
  } start_t;

  // host records
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned BEAT_BYTES = 16;

  typedef enum logic [2:0] {
    RING_DUMP = 3'd0,
    RING_MEAS = 3'd1,
    RING_SYM  = 3'd2,
    RING_ACQ  = 3'd3,
    RING_DEC  = 3'd4
  } ring_id_t;

  localparam int unsigned N_HOST_RINGS = 5;
  localparam int unsigned DUMP_BEATS = 8;
  localparam int unsigned MEAS_BEATS = 4;
  localparam int unsigned MEAS_EPOCH_W = 32;
  localparam int unsigned SAMPLE_OFFSET_W = CHUNK_LOG2 + 1;
  localparam int unsigned SYM_BEATS = 2;
  localparam int unsigned ACQ_BEATS = 4;
  localparam int unsigned MAX_RECORD_BEATS = 8;

  typedef enum logic [3:0] {
    REC_DUMP = 4'h1,
    REC_MEAS = 4'h2,
    REC_SYM  = 4'h3,
    REC_ACQ  = 4'h4,
    REC_DEC  = 4'h5
  } rec_type_t;

  // record header, beat 0 bits 63:0 of every record
  typedef struct packed {
    logic [7:0]       flags;
    logic [17:0]      reserved;
    logic [SEQ_W-1:0] seq;
    logic [3:0]       length_beats;
    logic [1:0]       gen;
    logic             reserved_b;
    logic [CH_W-1:0]  ch;
    logic [3:0]       reserved_c;
    rec_type_t        rec_type;
  } rec_header_t;

  // host side
  localparam int unsigned AXIL_ADDR_W = 20;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_MAX_BEATS = 16;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_t;

  // host commands and memory windows
  typedef enum logic [1:0] {
    CTL_COMMIT = 2'd0,
    CTL_START  = 2'd1,
    CTL_STOP   = 2'd2
  } ctl_op_t;

  typedef enum logic [1:0] {
    MEM_CODE_RAM  = 2'd0,
    MEM_SECONDARY = 2'd1,
    MEM_SLOT      = 2'd2
  } mem_target_t;

  // commit refusal codes
  typedef enum logic [3:0] {
    CFG_OK               = 4'd0,
    CFG_ERR_CODE_LEN     = 4'd1,
    CFG_ERR_TAP_OFF      = 4'd2,
    CFG_ERR_ALTBOC_EL    = 4'd3,
    CFG_ERR_INT_LEN      = 4'd4,
    CFG_ERR_SEC          = 4'd5,
    CFG_ERR_SYM          = 4'd6,
    CFG_ERR_BUSY         = 4'd7,
    CFG_ERR_START_WINDOW = 4'd8,
    CFG_ERR_E5_MODE      = 4'd9,
    CFG_ERR_STREAM       = 4'd10,
    CFG_ERR_SYNC         = 4'd11
  } cfg_err_t;

  // interrupt causes
  typedef enum int unsigned {
    IRQ_DUMP_RING      = 0,
    IRQ_MEAS_RING      = 1,
    IRQ_SYM_RING       = 2,
    IRQ_ACQ_RING       = 3,
    IRQ_RECORD_DROP    = 4,
    IRQ_AXI_ERROR      = 5,
    IRQ_OVERRUN        = 6,
    IRQ_LATE           = 7,
    IRQ_CFG_ERROR      = 8,
    IRQ_LOCK           = 9,
    IRQ_STREAM_RESTART = 10,
    IRQ_ACQ_DONE       = 11,
    IRQ_COAST_TIMEOUT  = 12,
    IRQ_TIME_MARK      = 13,
    IRQ_DEC_RING       = 14,
    IRQ_DEC_DROP       = 15
  } irq_cause_t;

  localparam int unsigned N_IRQ = 16;

  // register blocks held by the units behind the host's register bus;
  // unit u answers byte offsets REG_UNIT_BASE * (u + 1) to REG_UNIT_BASE * (u + 2) - 1,
  // the loop also answers channel block offsets 0xC0 to 0xFF, and the decoder
  // its code memory window
  typedef enum logic [2:0] {
    REG_UNIT_INTAKE = 3'd0,
    REG_UNIT_MEAS   = 3'd1,
    REG_UNIT_ACQ    = 3'd2,
    REG_UNIT_COMB   = 3'd3,
    REG_UNIT_LOOP   = 3'd4,
    REG_UNIT_DEC    = 3'd5
  } reg_unit_t;

  localparam int unsigned N_REG_UNITS = 6;
  localparam int unsigned REG_UNIT_BASE = 4096;
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_CHAN_LOOP_OFFSET = 192;
  localparam int unsigned REG_CHAN_LOOP_WORDS = 16;
  localparam int unsigned REG_CHAN_FLAG = 32768;
  localparam int unsigned REG_DEC_CODE_FLAG = 32768;

  // register words
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned REG_DATA_W = AXIL_DATA_W;
  localparam int unsigned REG_STRB_W = REG_DATA_W / BYTE_W;
  localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / BYTE_W;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned REG_BYTE_OFFSET_W = 2;
  localparam int unsigned EVENT_COUNT_W = REG_DATA_W;
  localparam int unsigned BEAT_OFFSET_W = 4;
  localparam int unsigned RING_SIZE_LOG2_W = 5;
  localparam int unsigned BURST_BEATS_W = 5;
  localparam int unsigned MARGIN_W = 16;
  localparam int unsigned RING_MACRO_W = 2;
  localparam int unsigned BIT_EPOCHS_W = 6;
  localparam int unsigned BIT_WIN_W = 5;
  localparam int unsigned AXI_RESP_ERROR_BIT = 1;

  // memory windows
  localparam int unsigned WINDOW_ADDR_W = 12;
  localparam int unsigned WINDOW_WORDS = 8;
  localparam int unsigned WINDOW_WORD_W = 3;
  localparam int unsigned SHADOW_ROW_W = 256;
  localparam int unsigned CHIP_BEATS_W = 4;
  localparam int unsigned SEC_NEIGHBOURS = 3;

  // measurement widths
  localparam int unsigned TICK_HI_W = TICK_W - TICK_LO_W;
  localparam int unsigned MARK_LOST_W = 16;
  localparam int unsigned PPS_TIME_W = 32;
  localparam int unsigned MEAS_BOUND_W = TICK_LO_W;

  // record header fields
  localparam int unsigned REC_FLAGS_W = 8;
  localparam int unsigned REC_LENGTH_W = 4;

  // global register words by index
  localparam int unsigned GLOBAL_INDEX_W = 10;
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_ID = GLOBAL_INDEX_W'(0);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_VERSION = GLOBAL_INDEX_W'(1);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_BUILD = GLOBAL_INDEX_W'(2);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_CTRL = GLOBAL_INDEX_W'(4);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_E5_MODE = GLOBAL_INDEX_W'(5);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_CMD_STATUS = GLOBAL_INDEX_W'(6);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_IF_RATE = GLOBAL_INDEX_W'(8);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_IF_RATE_LAST = GLOBAL_INDEX_W'(15);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_LATE_COUNT = GLOBAL_INDEX_W'(16);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_OVERRUN_COUNT = GLOBAL_INDEX_W'(17);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_REFUSED_COUNT = GLOBAL_INDEX_W'(18);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_FE_STATUS = GLOBAL_INDEX_W'(19);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_L1_DROP_COUNT = GLOBAL_INDEX_W'(20);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_E5_DROP_COUNT = GLOBAL_INDEX_W'(21);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_IRQ_STATUS = GLOBAL_INDEX_W'(32);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_IRQ_ENABLE = GLOBAL_INDEX_W'(33);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_IRQ_RAW = GLOBAL_INDEX_W'(34);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_STREAM = GLOBAL_INDEX_W'(48);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_STREAM_LAST = GLOBAL_INDEX_W'(63);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_RING = GLOBAL_INDEX_W'(64);
  localparam logic [GLOBAL_INDEX_W-1:0] GLOBAL_RING_LAST = GLOBAL_INDEX_W'(143);

  // host ring register words
  localparam int unsigned RING_REG_W = 4;
  localparam logic [RING_REG_W-1:0] RING_REG_BASE_LO = RING_REG_W'(0);
  localparam logic [RING_REG_W-1:0] RING_REG_BASE_HI = RING_REG_W'(1);
  localparam logic [RING_REG_W-1:0] RING_REG_SIZE = RING_REG_W'(2);
  localparam logic [RING_REG_W-1:0] RING_REG_WR_INDEX = RING_REG_W'(3);
  localparam logic [RING_REG_W-1:0] RING_REG_RD_INDEX = RING_REG_W'(4);
  localparam logic [RING_REG_W-1:0] RING_REG_CTRL = RING_REG_W'(5);
  localparam logic [RING_REG_W-1:0] RING_REG_STATUS = RING_REG_W'(6);
  localparam logic [RING_REG_W-1:0] RING_REG_DROP_COUNT = RING_REG_W'(7);
  localparam logic [RING_REG_W-1:0] RING_REG_RECORD_COUNT = RING_REG_W'(8);

  // bit within a code word
  localparam int unsigned CODE_BIT_W = 8;

  // jobs a lane holds, one running and one queued
  localparam int unsigned LANE_JOBS = 2;

  // AXI bursts stay within a 4 KB page
  localparam int unsigned AXI_PAGE_W = 12;

  // verilator lint_on UNUSEDPARAM

endpackage
