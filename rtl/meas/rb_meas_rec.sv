module rb_meas_rec
  import rb_pkg::*;
#(
    parameter int unsigned CHANNELS = 80
) (
    input logic clk,
    input logic rst_n,

    // channel measurements
    input  logic                              chan_valid,
    output logic                              chan_ready,
    input  logic        [           CH_W-1:0] chan_ch,
    input  logic        [          GEN_W-1:0] chan_gen,
    input  logic        [   MEAS_EPOCH_W-1:0] chan_epoch,
    input  logic        [        CHUNK_W-1:0] chan_chunk,
    input  stream_t                           chan_stream,
    input  logic        [SAMPLE_OFFSET_W-1:0] chan_offset,
    input  logic                              chan_split,
    input  logic                              chan_wrap,
    input  logic        [         TICK_W-1:0] chan_carrier,
    input  logic        [     CHIP_IDX_W-1:0] chan_code_idx,
    input  logic        [    CHIP_FRAC_W-1:0] chan_code_frac,
    input  logic        [     CHIP_IDX_W-1:0] chan_fine_idx,
    input  logic        [    CHIP_FRAC_W-1:0] chan_fine_frac,
    input  logic signed [         RATE_W-1:0] chan_carr_rate,
    input  logic        [         RATE_W-1:0] chan_code_rate,
    input  logic signed [    CHIP_FRAC_W-1:0] chan_sc_offset,
    input  logic        [        EPOCH_W-1:0] chan_epoch_count,
    input  logic        [      SEC_IDX_W-1:0] chan_sec_idx,
    input  loop_mode_t                        chan_mode,

    // epoch records
    input  logic                    epoch_valid,
    output logic                    epoch_ready,
    input  logic [       SEQ_W-1:0] epoch_number,
    input  logic [      TICK_W-1:0] epoch_instant,
    input  logic                    epoch_bounded,
    input  logic                    epoch_commanded,
    input  logic [MAX_CHANNELS-1:0] epoch_reported,
    input  logic [MAX_CHANNELS-1:0] epoch_absent,
    input  logic [MAX_CHANNELS-1:0] epoch_missing,

    // time-mark records
    input  logic                     mark_valid,
    output logic                     mark_ready,
    input  logic [       TICK_W-1:0] mark_stamp,
    input  logic [EVENT_COUNT_W-1:0] mark_count,
    input  logic [EVENT_COUNT_W-1:0] mark_lost,
    input  logic                     mark_lost_flag,

    rb_record_if.source record
);

  localparam logic [CH_W-1:0] NoChannel = '1;
  localparam int unsigned ChanSlots = 1 << CH_W;
  localparam int unsigned BeatIndexW = $clog2(MEAS_BEATS);
  localparam int unsigned HeaderW = $bits(rec_header_t);
  localparam int unsigned CodePhaseW = CHIP_IDX_W + CHIP_FRAC_W;

  // channel record fields, by beat
  localparam int unsigned CodePhaseLsb = TICK_W;
  localparam int unsigned CarrRateLsb = BEAT_W / 2;
  localparam int unsigned CodeRateLsb = CarrRateLsb + RATE_W;
  localparam int unsigned EpochCountLsb = 32;
  localparam int unsigned SecIdxLsb = 40;
  localparam int unsigned ModeLsb = 52;
  localparam int unsigned OffsetLsb = 64;
  localparam int unsigned StreamLsb = 80;

  typedef enum logic [1:0] {
    KIND_CHANNEL = 2'd0,
    KIND_EPOCH   = 2'd1,
    KIND_MARK    = 2'd2
  } kind_t;

  // per-channel sequence, restarted when a record's generation differs from the previous one's
  logic [SEQ_W-1:0] seq_q[CHANNELS];
  logic [GEN_W-1:0] gen_q[CHANNELS];
  logic [SEQ_W-1:0] seq_pad[ChanSlots];
  logic [GEN_W-1:0] gen_pad[ChanSlots];
  logic [SEQ_W-1:0] chan_seq;

  for (genvar ch = 0; ch < ChanSlots; ch++) begin : g_pad
    if (ch < CHANNELS) begin : g_channel
      assign seq_pad[ch] = seq_q[ch];
      assign gen_pad[ch] = gen_q[ch];
    end else begin : g_none
      assign seq_pad[ch] = '0;
      assign gen_pad[ch] = '0;
    end
  end

  assign chan_seq = gen_pad[chan_ch] == chan_gen ? seq_pad[chan_ch] : '0;

  function automatic logic [HeaderW-1:0] header(kind_t kind, logic [CH_W-1:0] ch,
                                                logic [GEN_W-1:0] gen, logic [SEQ_W-1:0] seq,
                                                logic flag_a, logic flag_b);
    rec_header_t value;
    value = '0;
    value.rec_type = REC_MEAS;
    value.ch = ch;
    value.gen = gen;
    value.length_beats = REC_LENGTH_W'(MEAS_BEATS);
    value.seq = seq;
    value.flags = REC_FLAGS_W'({flag_b, flag_a, kind});
    return value;
  endfunction

  // record assembly
  logic [MEAS_BEATS-1:0][BEAT_W-1:0] beats_q;
  logic [BeatIndexW-1:0] beat_q;
  logic busy_q;
  logic free;
  logic take_mark;
  logic take_chan;
  logic take_epoch;
  logic [MEAS_BEATS-1:0][BEAT_W-1:0] chan_beats;
  logic [MEAS_BEATS-1:0][BEAT_W-1:0] epoch_beats;
  logic [MEAS_BEATS-1:0][BEAT_W-1:0] mark_beats;

  // back-to-back records
  assign free        = !busy_q || (record.ready && beat_q == BeatIndexW'(MEAS_BEATS - 1));
  assign take_mark   = free && mark_valid;
  assign take_chan   = free && !mark_valid && chan_valid;
  assign take_epoch  = free && !mark_valid && !chan_valid && epoch_valid;
  assign mark_ready  = take_mark;
  assign chan_ready  = take_chan;
  assign epoch_ready = take_epoch;

  always_comb begin
    chan_beats = '0;
    chan_beats[0] = {
      chan_chunk,
      chan_epoch,
      header(KIND_CHANNEL, chan_ch, chan_gen, chan_seq, chan_split, chan_wrap)
    };
    chan_beats[1][TICK_W-1:0] = chan_carrier;
    chan_beats[1][CodePhaseLsb+:CodePhaseW] = {chan_code_idx, chan_code_frac};
    chan_beats[2][CodePhaseW-1:0] = {chan_fine_idx, chan_fine_frac};
    chan_beats[2][CarrRateLsb+:RATE_W] = chan_carr_rate;
    chan_beats[2][CodeRateLsb+:RATE_W] = chan_code_rate;
    chan_beats[3][CHIP_FRAC_W-1:0] = chan_sc_offset;
    chan_beats[3][EpochCountLsb+:EPOCH_W] = chan_epoch_count;
    chan_beats[3][SecIdxLsb+:SEC_IDX_W] = chan_sec_idx;
    chan_beats[3][ModeLsb+:$bits(loop_mode_t)] = chan_mode;
    chan_beats[3][OffsetLsb+:SAMPLE_OFFSET_W] = chan_offset;
    chan_beats[3][StreamLsb+:$bits(stream_t)] = chan_stream;

    epoch_beats = '0;
    epoch_beats[0] = {
      epoch_instant, header(KIND_EPOCH, NoChannel, '0, epoch_number, epoch_bounded, epoch_commanded)
    };
    epoch_beats[1] = epoch_reported;
    epoch_beats[2] = epoch_absent;
    epoch_beats[3] = epoch_missing;

    mark_beats = '0;
    mark_beats[0] = {
      mark_stamp, header(KIND_MARK, NoChannel, '0, mark_count[SEQ_W-1:0], mark_lost_flag, 1'b0)
    };
    mark_beats[1][2*EVENT_COUNT_W-1:0] = {mark_lost, mark_count};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      beat_q <= '0;
    end else if (free) begin
      busy_q <= take_mark || take_chan || take_epoch;
      beat_q <= '0;
    end else if (record.ready) begin
      beat_q <= beat_q + BeatIndexW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (take_mark) beats_q <= mark_beats;
    else if (take_chan) beats_q <= chan_beats;
    else if (take_epoch) beats_q <= epoch_beats;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        seq_q[ch] <= '0;
        gen_q[ch] <= '0;
      end
    end else if (take_chan) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (chan_ch == CH_W'(ch)) begin
          seq_q[ch] <= chan_seq + SEQ_W'(1);
          gen_q[ch] <= chan_gen;
        end
      end
    end
  end

  assign record.valid = busy_q;
  assign record.last  = beat_q == BeatIndexW'(MEAS_BEATS - 1);
  assign record.ring  = RING_MEAS;
  assign record.data  = beats_q[beat_q];

endmodule
