module rb_dec_record
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    parameter int unsigned CHANNELS = 80
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  logic                                     bit_valid,
    input  logic               [DEC_PART_BITS_W-1:0] bit_addr,
    input  logic                                     bit_value,
    input  logic                                     send,
    input  logic               [           CH_W-1:0] ch,
    input  logic               [          GEN_W-1:0] gen,
    input  logic               [                7:0] flags,
    input  dec_rec_time_t                            time_fields,
    input  dec_rec_part_t                            part_fields,
    output logic                                     sent,
           rb_record_if.source                       record
);

  localparam int unsigned DataBeats = (DEC_PART_BITS_MAX + BEAT_W - 1) / BEAT_W;
  localparam int unsigned BeatW = $clog2(MAX_RECORD_BEATS);
  localparam int unsigned HeadBeats = 2;

  // part bits
  logic [DataBeats-1:0][BEAT_W-1:0] bits_q;

  always_ff @(posedge clk) begin
    if (clear) begin
      bits_q <= '0;
    end else if (bit_valid) begin
      bits_q[bit_addr[DEC_PART_BITS_W-1:7]][bit_addr[6:0]] <= bit_value;
    end
  end

  logic [MAX_RECORD_BEATS-1:0][BEAT_W-1:0] bits_padded;

  assign bits_padded = $bits(bits_padded)'(bits_q);

  // per-channel sequence numbers
  logic [CHANNELS-1:0][SEQ_W-1:0] seq_q;
  logic [SEQ_W-1:0] seq_now_q;
  logic [CH_W-1:0] ch_q;

  // record in progress
  logic active_q;
  logic loading_q;
  logic [BeatW-1:0] beat_q;
  logic record_done;

  // every record of a ring has one length, so a part of few bits is padded with zero beats
  localparam logic [BeatW-1:0] LastBeat = BeatW'(MAX_RECORD_BEATS - 1);

  assign record_done = record.valid && record.ready && record.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      loading_q <= 1'b0;
      beat_q <= '0;
      ch_q <= '0;
    end else begin
      loading_q <= send;
      if (send) ch_q <= ch;
      if (loading_q) begin
        active_q <= 1'b1;
        beat_q   <= '0;
      end else if (record.valid && record.ready) begin
        beat_q <= beat_q + 1'b1;
        if (record.last) active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (record_done) begin
      seq_q[ch_q] <= seq_now_q + 1'b1;
    end
  end

  logic [(1<<CH_W)-1:0][SEQ_W-1:0] seq_padded;

  assign seq_padded = $bits(seq_padded)'(seq_q);

  always_ff @(posedge clk) begin
    if (loading_q) seq_now_q <= seq_padded[ch_q];
  end

  // beats
  rec_header_t header;
  logic [BEAT_W-1:0] head_beat;
  logic [BEAT_W-1:0] part_beat;

  always_comb begin
    header = '0;
    header.rec_type = REC_DEC;
    header.ch = ch;
    header.gen = gen;
    header.length_beats = 4'(MAX_RECORD_BEATS);
    header.seq = seq_now_q;
    header.flags = flags;
  end

  assign head_beat = {time_fields, header};
  assign part_beat = BEAT_W'(part_fields);

  assign record.valid = rst_n && active_q;
  assign record.last = beat_q == LastBeat;
  assign record.ring = RING_DEC;
  assign record.data = beat_q == '0 ? head_beat : beat_q == BeatW'(1) ? part_beat :
      bits_padded[beat_q-BeatW'(HeadBeats)];

  assign sent = record_done;

endmodule
