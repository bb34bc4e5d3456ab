module rb_acq_feed
  import rb_pkg::*;
  import rb_acq_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // own search fields only
    input  acq_cfg_t                               cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                   start,
    input  logic                                   abort_req,
    output logic                                   running,
    output logic                                   snap_en,
    output logic     [            SNAP_WORD_W-2:0] snap_addr,
    input  logic     [            RING_WORD_W-1:0] snap_data,
    output logic                                   code_en,
    output logic     [     $clog2(CODE_WORDS)-1:0] code_addr,
    input  logic     [              CHIP_BEAT-1:0] code_data,
    output logic                                   acc_en,
    output logic     [    FFT_LOG2-ACC_LANE_W-1:0] acc_addr,
    input  logic     [ACC_LANES*$bits(cplx_t)-1:0] acc_data,
    output logic                                   frame_valid,
    output frame_t                                 frame,
    output logic                                   fft_advance,
    output cplx_t                                  fft_data,
    output fft_tag_t                               fft_tag
);

  localparam logic [FFT_LOG2-1:0] LastPos = FFT_LOG2'(FFT_POINTS - 1);
  localparam logic [FFT_LOG2-1:0] DecidePos = FFT_LOG2'(FFT_POINTS - 32);
  localparam logic [FFT_LOG2-1:0] ReplicaEndPos = FFT_LOG2'(FFT_HALF);
  localparam int unsigned FlushFrames = 2;
  localparam int unsigned GapFrames = 2;
  localparam int unsigned IdleFramesW = 2;
  localparam int unsigned PhaseHalfW = BIN_FREQ_W / 2;
  localparam int unsigned ChipBeatLog2 = $clog2(CHIP_BEAT);
  localparam int unsigned PatternIndexW = $clog2(PATTERN_W);
  localparam int unsigned SubcarrierFracW = 8;
  localparam int unsigned ParityProductW = SubcarrierFracW + SYM_PER_CHIP_W;

  typedef enum logic [2:0] {
    SEQ_IDLE    = 3'd0,
    SEQ_SIGNAL  = 3'd1,
    SEQ_REPLICA = 3'd2,
    SEQ_GAP     = 3'd3,
    SEQ_INVERSE = 3'd4,
    SEQ_FLUSH   = 3'd5
  } seq_t;

  // frame sequence and search loops
  seq_t seq_q;
  seq_t next_seq_q;
  logic [FFT_LOG2-1:0] pos_q;
  logic [IdleFramesW-1:0] idle_frames_q;
  logic [SEG_W-1:0] segment_q;
  logic [BLOCKS_W-1:0] block_q;
  logic [WIN_W-1:0] window_q;
  logic [BIN_W-1:0] bin_q;
  logic [HYP_W-1:0] hyp_q;
  logic [SNAP_INDEX_W-1:0] block_base_q;
  logic [SNAP_INDEX_W-1:0] block_step_q;
  logic [WIN_W-1:0] windows_q;
  logic [BIN_FREQ_W-1:0] bin_freq_q;
  logic abort_q;
  logic exhausted_q;
  logic last_group;
  logic frame_end;

  assign frame_end = seq_q != SEQ_IDLE && pos_q == LastPos;
  assign last_group = block_q == cfg.blocks - 1'b1 && window_q == windows_q - 1'b1 &&
      bin_q == cfg.bin_count - 1'b1 && hyp_q == cfg.hyps - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= SEQ_IDLE;
      next_seq_q <= SEQ_IDLE;
      pos_q <= '0;
      idle_frames_q <= '0;
      segment_q <= '0;
      block_q <= '0;
      window_q <= '0;
      bin_q <= '0;
      hyp_q <= '0;
      block_base_q <= '0;
      block_step_q <= '0;
      windows_q <= '0;
      bin_freq_q <= '0;
      abort_q <= 1'b0;
    end else begin
      if (abort_req && seq_q != SEQ_IDLE) abort_q <= 1'b1;
      if (seq_q != SEQ_IDLE) pos_q <= pos_q + 1'b1;

      if (start && seq_q == SEQ_IDLE) begin
        seq_q <= SEQ_SIGNAL;
        pos_q <= '0;
        segment_q <= '0;
        block_q <= '0;
        window_q <= '0;
        bin_q <= '0;
        hyp_q <= '0;
        block_base_q <= '0;
        block_step_q <= SNAP_INDEX_W'(cfg.period) * SNAP_INDEX_W'(cfg.periods);
        windows_q <= WIN_W'((PERIOD_W + 1)'(cfg.period) + (PERIOD_W + 1)'(WINDOW_LAGS - 1) >>
                            WINDOW_LOG2);
        bin_freq_q <= cfg.bin_first;
        abort_q <= 1'b0;
      end

      // next frame and loop steps
      if (seq_q != SEQ_IDLE && pos_q == DecidePos) begin
        unique case (seq_q)
          SEQ_SIGNAL: next_seq_q <= SEQ_REPLICA;
          SEQ_REPLICA: begin
            if (exhausted_q) begin
              next_seq_q <= SEQ_GAP;
              idle_frames_q <= IdleFramesW'(GapFrames - 1);
            end else begin
              next_seq_q <= SEQ_SIGNAL;
              segment_q  <= segment_q + 1'b1;
            end
          end
          SEQ_GAP: next_seq_q <= idle_frames_q == '0 ? SEQ_INVERSE : SEQ_GAP;
          SEQ_INVERSE: begin
            segment_q  <= '0;
            next_seq_q <= SEQ_SIGNAL;
            if (block_q != cfg.blocks - 1'b1) begin
              block_q <= block_q + 1'b1;
              block_base_q <= block_base_q + block_step_q;
            end else begin
              block_q <= '0;
              block_base_q <= '0;
              if (window_q != windows_q - 1'b1) begin
                window_q <= window_q + 1'b1;
              end else begin
                window_q <= '0;
                if (bin_q != cfg.bin_count - 1'b1) begin
                  bin_q <= bin_q + 1'b1;
                  bin_freq_q <= bin_freq_q + cfg.bin_step;
                end else begin
                  bin_q <= '0;
                  bin_freq_q <= cfg.bin_first;
                  hyp_q <= hyp_q + 1'b1;
                end
              end
            end
            if (last_group) begin
              next_seq_q <= SEQ_FLUSH;
              idle_frames_q <= IdleFramesW'(FlushFrames - 1);
            end
          end
          default: next_seq_q <= idle_frames_q == '0 ? SEQ_IDLE : SEQ_FLUSH;
        endcase
        if (abort_q && seq_q != SEQ_FLUSH) begin
          next_seq_q <= SEQ_FLUSH;
          idle_frames_q <= IdleFramesW'(FlushFrames - 1);
        end
      end

      if (frame_end) begin
        seq_q <= next_seq_q;
        if ((seq_q == SEQ_GAP || seq_q == SEQ_FLUSH) && next_seq_q == seq_q) begin
          idle_frames_q <= idle_frames_q - 1'b1;
        end
      end
    end
  end

  // next frame start
  logic [SNAP_INDEX_W-1:0] next_index_q;
  logic [  BIN_FREQ_W-1:0] phase_low_q;
  logic [  PhaseHalfW-1:0] phase_cross_a_q;
  logic [  PhaseHalfW-1:0] phase_cross_b_q;
  logic [  PhaseHalfW-1:0] phase_cross_q;
  logic [  BIN_FREQ_W-1:0] next_phase_q;

  always_ff @(posedge clk) begin
    if (pos_q == DecidePos + 1'b1) begin
      next_index_q <= block_base_q + (SNAP_INDEX_W'(window_q) + SNAP_INDEX_W'(segment_q) <<
                                      WINDOW_LOG2);
    end
    phase_low_q <= bin_freq_q[PhaseHalfW-1:0] * next_index_q[PhaseHalfW-1:0];
    phase_cross_a_q <=
        PhaseHalfW'(bin_freq_q[BIN_FREQ_W-1:PhaseHalfW] * next_index_q[PhaseHalfW-1:0]);
    phase_cross_b_q <= PhaseHalfW'(bin_freq_q[PhaseHalfW-1:0] *
                                   PhaseHalfW'(next_index_q[SNAP_INDEX_W-1:PhaseHalfW]));
    phase_cross_q <= phase_cross_a_q + phase_cross_b_q;
    next_phase_q <= phase_low_q + {phase_cross_q, PhaseHalfW'(0)};
  end

  // signal source
  logic [SNAP_INDEX_W-1:0] index_q;
  logic [  BIN_FREQ_W-1:0] phase_q;
  logic [SNAP_INDEX_W-1:0] snap_limit;

  assign snap_limit = cfg.words == '0 ? SNAP_INDEX_W'(SNAP_SAMPLES) :
      SNAP_INDEX_W'(cfg.words) << WORD_SAMPLES_LOG2;

  always_ff @(posedge clk) begin
    if (start && seq_q == SEQ_IDLE) begin
      index_q <= '0;
      phase_q <= '0;
    end else if (frame_end) begin
      index_q <= next_index_q;
      phase_q <= next_phase_q;
    end else begin
      index_q <= index_q + 1'b1;
      phase_q <= phase_q + bin_freq_q;
    end
  end

  // replica source
  logic [PERIODS_W-1:0] period_q;
  logic [PERIOD_W-1:0] in_period_q;
  logic [CODE_LEN_W-1:0] chip_q;
  logic [RATE_W-1:0] chip_frac_q;
  logic replica_step;
  logic replica_restart;
  logic [RATE_W:0] frac_sum;
  logic [CODE_LEN_W-1:0] chip_up;

  assign replica_step = seq_q == SEQ_REPLICA && !pos_q[FFT_LOG2-1];
  assign replica_restart = (start && seq_q == SEQ_IDLE) ||
      (frame_end && next_seq_q == SEQ_REPLICA && segment_q == '0);
  assign frac_sum = {1'b0, chip_frac_q} + {1'b0, cfg.code_rate};
  assign chip_up = chip_q + 1'b1 == cfg.code_len ? '0 : chip_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_q <= '0;
      in_period_q <= '0;
      chip_q <= '0;
      chip_frac_q <= '0;
      exhausted_q <= 1'b0;
    end else if (replica_restart) begin
      period_q <= '0;
      in_period_q <= '0;
      chip_q <= '0;
      chip_frac_q <= '0;
      exhausted_q <= 1'b0;
    end else if (replica_step) begin
      if (in_period_q == cfg.period - 1'b1) begin
        in_period_q <= '0;
        period_q <= period_q + 1'b1;
        chip_q <= '0;
        chip_frac_q <= '0;
      end else begin
        in_period_q <= in_period_q + 1'b1;
        chip_frac_q <= frac_sum[RATE_W-1:0];
        if (frac_sum[RATE_W]) chip_q <= chip_up;
      end
    end else if (seq_q == SEQ_REPLICA && pos_q == ReplicaEndPos) begin
      exhausted_q <= period_q >= cfg.periods;
    end
  end

  // stage 0: memory reads
  assign snap_en = seq_q == SEQ_SIGNAL;
  assign snap_addr = index_q[WORD_SAMPLES_LOG2+:SNAP_WORD_W-1];
  assign code_en = seq_q == SEQ_REPLICA;
  assign code_addr = chip_q[CODE_LEN_W-1:ChipBeatLog2];
  assign acc_en = seq_q == SEQ_INVERSE;
  assign acc_addr = bitrev13(pos_q) [FFT_LOG2-1:ACC_LANE_W];

  seq_t seq_1_q;
  logic valid_1_q;
  fft_tag_t tag_1_q;
  logic [WORD_SAMPLES_LOG2-1:0] lane_1_q;
  logic in_range_1_q;
  logic [TRIG_PHASES_LOG2-1:0] phase_1_q;
  logic [ChipBeatLog2-1:0] chip_bit_1_q;
  logic negate_1_q;
  logic replica_on_1_q;
  logic [ACC_LANE_W-1:0] acc_lane_1_q;
  fft_tag_t tag_0;

  always_comb begin
    tag_0 = '0;
    unique case (seq_q)
      SEQ_SIGNAL:
      tag_0 = '{live: 1'b1, kind: FRAME_SIGNAL, inverse: 1'b0, mask: cfg.mask_signal};
      SEQ_REPLICA:
      tag_0 = '{live: 1'b1, kind: FRAME_REPLICA, inverse: 1'b0, mask: cfg.mask_replica};
      SEQ_INVERSE:
      tag_0 = '{live: 1'b1, kind: FRAME_INVERSE, inverse: 1'b1, mask: cfg.mask_inverse};
      default: tag_0 = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    logic sub_odd;
    sub_odd = subcarrier_odd(chip_frac_q[RATE_W-1-:SubcarrierFracW], cfg.sym);
    seq_1_q <= seq_q;
    tag_1_q <= tag_0;
    lane_1_q <= index_q[WORD_SAMPLES_LOG2-1:0];
    in_range_1_q <= index_q < snap_limit;
    phase_1_q <= phase_q[BIN_FREQ_W-1-:TRIG_PHASES_LOG2];
    chip_bit_1_q <= chip_q[ChipBeatLog2-1:0];
    negate_1_q <= (cfg.sym != SYM_PER_CHIP_W'(1) && sub_odd) ^
        cfg.pattern[PatternIndexW'(hyp_q)+PatternIndexW'(period_q)];
    replica_on_1_q <= replica_step && period_q < cfg.periods;
    acc_lane_1_q <= bitrev13(pos_q) [ACC_LANE_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_1_q <= 1'b0;
    else valid_1_q <= seq_q != SEQ_IDLE;
  end

  // half-subcarrier symbol parity
  function automatic logic subcarrier_odd(input logic [SubcarrierFracW-1:0] fraction,
                                          input logic [SYM_PER_CHIP_W-1:0] symbols);
    // verilator lint_off UNUSEDSIGNAL
    logic [ParityProductW-1:0] product;
    // verilator lint_on UNUSEDSIGNAL
    product = ParityProductW'(fraction) * ParityProductW'(symbols);
    return product[SubcarrierFracW];
  endfunction

  // stage 1: operand select
  seq_t seq_2_q;
  logic valid_2_q;
  fft_tag_t tag_2_q;
  logic signed [LEVEL_W-1:0] level_i_2_q;
  logic signed [LEVEL_W-1:0] level_q_2_q;
  logic signed [TRIG_W-1:0] cos_2_q;
  logic signed [TRIG_W-1:0] sin_2_q;
  cplx_t other_2_q;
  logic [CSAMPLE_W-1:0] snap_sample;
  cplx_t acc_sample;

  assign snap_sample = snap_data[lane_1_q*CSAMPLE_W+:CSAMPLE_W];
  assign acc_sample  = acc_data[acc_lane_1_q*$bits(cplx_t)+:$bits(cplx_t)];

  always_ff @(posedge clk) begin
    logic [2*TRIG_W-1:0] trig_pair;
    trig_pair = trig(phase_1_q);
    seq_2_q <= seq_1_q;
    tag_2_q <= tag_1_q;
    level_i_2_q <= in_range_1_q ? {snap_sample[SAMPLE_W-1:0], 1'b1} : '0;
    level_q_2_q <= in_range_1_q ? {snap_sample[CSAMPLE_W-1:SAMPLE_W], 1'b1} : '0;
    cos_2_q <= trig_pair[2*TRIG_W-1:TRIG_W];
    sin_2_q <= trig_pair[TRIG_W-1:0];
    if (seq_1_q == SEQ_INVERSE) begin
      other_2_q <= acc_sample;
    end else if (seq_1_q == SEQ_REPLICA && replica_on_1_q) begin
      other_2_q.re <= code_data[chip_bit_1_q] ^ negate_1_q ? -FFT_W'(REPLICA_LEVEL) :
          FFT_W'(REPLICA_LEVEL);
      other_2_q.im <= '0;
    end else begin
      other_2_q <= '0;
    end
  end

  // stage 2: mixing products
  seq_t seq_3_q;
  logic valid_3_q;
  fft_tag_t tag_3_q;
  logic signed [MIXED_W-1:0] prod_ic_3_q;
  logic signed [MIXED_W-1:0] prod_qs_3_q;
  logic signed [MIXED_W-1:0] prod_qc_3_q;
  logic signed [MIXED_W-1:0] prod_is_3_q;
  cplx_t other_3_q;

  always_ff @(posedge clk) begin
    seq_3_q <= seq_2_q;
    tag_3_q <= tag_2_q;
    prod_ic_3_q <= MIXED_W'(level_i_2_q * cos_2_q);
    prod_qs_3_q <= MIXED_W'(level_q_2_q * sin_2_q);
    prod_qc_3_q <= MIXED_W'(level_q_2_q * cos_2_q);
    prod_is_3_q <= MIXED_W'(level_i_2_q * sin_2_q);
    other_3_q <= other_2_q;
  end

  // stage 3: transform input
  logic valid_4_q;
  fft_tag_t tag_4_q;
  cplx_t data_4_q;

  always_ff @(posedge clk) begin
    tag_4_q <= tag_3_q;
    if (seq_3_q == SEQ_SIGNAL) begin
      data_4_q.re <= FFT_W'(prod_ic_3_q) + FFT_W'(prod_qs_3_q);
      data_4_q.im <= FFT_W'(prod_qc_3_q) - FFT_W'(prod_is_3_q);
    end else begin
      data_4_q <= other_3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2_q <= 1'b0;
      valid_3_q <= 1'b0;
      valid_4_q <= 1'b0;
    end else begin
      valid_2_q <= valid_1_q;
      valid_3_q <= valid_2_q;
      valid_4_q <= valid_3_q;
    end
  end

  assign fft_advance = valid_4_q;
  assign fft_data = data_4_q;
  assign fft_tag = tag_4_q;

  // frame descriptors, in input order
  assign frame_valid = pos_q == '0 &&
      (seq_q == SEQ_SIGNAL || seq_q == SEQ_REPLICA || seq_q == SEQ_INVERSE);

  always_comb begin
    frame = '0;
    frame.kind = tag_0.kind;
    frame.first_segment = segment_q == '0;
    frame.first_block = block_q == '0;
    frame.last_block = block_q == cfg.blocks - 1'b1;
    frame.last_frame = seq_q == SEQ_INVERSE && last_group;
    frame.window = window_q;
    frame.bin = bin_q;
    frame.hyp = hyp_q;
  end

  assign running = seq_q != SEQ_IDLE || valid_1_q || valid_2_q || valid_3_q || valid_4_q;

endmodule
