module rb_sync_out
  import rb_pkg::*;
  import rb_sync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // one update's records and link items, held by the sender until the next load
    input  logic         load,
    input  sync_output_t out,
    output logic         finished,

    rb_record_if.source record,
    rb_sym_if.source    symbols
);

  localparam int unsigned Slots = 3;
  localparam int unsigned SlotEvent = 0;
  localparam int unsigned LenW = 8;
  localparam int unsigned ScoreW = 12;
  localparam int unsigned FlagEvent = 0;
  localparam int unsigned FlagLocked = 1;
  localparam int unsigned FlagSecondary = 2;
  localparam int unsigned FlagStream = 3;

  typedef struct packed {
    logic [BEAT_W-SCOUNT_W-$bits(rec_header_t)-1:0] reserved;
    logic [SCOUNT_W-1:0]                            index;
    rec_header_t                                    header;
  } head_beat_t;

  typedef struct packed {
    logic [BEAT_W-SCOUNT_W-SEC_IDX_W-LenW-2*SYM_SUM_W-3-1:0] reserved_b;
    logic [SCOUNT_W-1:0]                                     index;
    logic [1:0]                                              reserved_a;
    logic                                                    polarity;
    logic [SEC_IDX_W-1:0]                                    sec_idx;
    logic [LenW-1:0]                                         len;
    sym_sum_t                                                data;
    sym_sum_t                                                pilot;
  } symbol_beat_t;

  typedef struct packed {
    logic [BEAT_W-56-1:0]    reserved_c;
    logic [SYNC_TOTAL_W-1:0] total;
    logic [47-28-1:0]        reserved_b;
    logic [SYNC_BIN_W-1:0]   bin;
    logic [23-SYNC_POS_W:0]  reserved_a;
    logic [SYNC_POS_W-1:0]   pos;
  } bit_beat_t;

  typedef struct packed {
    logic [BEAT_W-73-1:0]       reserved_e;
    logic [SEC_WIN_COUNT_W-1:0] window;
    logic [3:0]                 reserved_d;
    logic [ScoreW-1:0]          second;
    logic [3:0]                 reserved_c;
    logic [ScoreW-1:0]          len;
    logic [3:0]                 reserved_b;
    logic [ScoreW-1:0]          best;
    logic [15-SEC_IDX_W:0]      reserved_a;
    logic [SEC_IDX_W-1:0]       hypothesis;
  } sec_beat_t;

  // what is left of the update, taken from the outcome in its first cycle
  logic [Slots-1:0] records_left;
  logic [Slots-1:0] records_left_q;
  logic [Slots-1:0] items_left;
  logic [Slots-1:0] items_left_q;
  logic [Slots-1:0] record_slot;
  logic [Slots-1:0] item_slot;
  logic [Slots-1:0] records_after;
  logic [Slots-1:0] items_after;
  logic beat;
  logic beat_q;
  logic [SEQ_W-1:0] seq;
  logic [SEQ_W-1:0] seq_q;
  logic record_done;

  assign records_left = load ? {out.record_on, out.event_on} : records_left_q;
  assign items_left = load ? {out.symbol_on, out.flush} : items_left_q;
  assign beat = load ? 1'b0 : beat_q;
  assign seq = load ? out.seq : seq_q;

  assign record_slot = records_left & -records_left;
  assign item_slot = items_left & -items_left;
  assign record_done = record.valid && record.ready && record.last;
  assign records_after = record_done ? records_left & ~record_slot : records_left;
  assign items_after = items_left & ~item_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_left_q <= '0;
      items_left_q <= '0;
      beat_q <= 1'b0;
    end else begin
      records_left_q <= records_after;
      items_left_q <= items_after;
      beat_q <= record.valid && record.ready ? !beat : beat;
    end
  end

  always_ff @(posedge clk) begin
    seq_q <= record_done ? seq + 1'b1 : seq;
  end

  assign finished = records_after == '0 && items_after == '0;

  // record beats
  head_beat_t head;
  symbol_beat_t symbol_beat;
  bit_beat_t bit_beat;
  sec_beat_t sec_beat;
  // verilator lint_off UNUSEDSIGNAL
  // a record carries both sums, the link the soft value
  sync_symbol_t symbol_rec;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    symbol_rec = record_slot[Slots-1] ? out.symbol[1] : out.symbol[0];

    head = '0;
    head.index = out.index;
    head.header.rec_type = REC_SYM;
    head.header.ch = out.ch;
    head.header.gen = out.gen;
    head.header.length_beats = REC_LENGTH_W'(SYM_BEATS);
    head.header.seq = seq;
    head.header.flags[FlagEvent] = record_slot[SlotEvent];
    head.header.flags[FlagLocked] = out.locked;
    head.header.flags[FlagSecondary] = record_slot[SlotEvent] && out.event_data.sec;
    head.header.flags[FlagStream] = record_slot[Slots-1];

    symbol_beat = '0;
    symbol_beat.index = symbol_rec.index;
    symbol_beat.polarity = symbol_rec.polarity;
    symbol_beat.sec_idx = symbol_rec.sec_idx;
    symbol_beat.len = LenW'(symbol_rec.len);
    symbol_beat.data = symbol_rec.data;
    symbol_beat.pilot = symbol_rec.pilot;

    bit_beat = '0;
    bit_beat.pos = out.event_data.pos;
    bit_beat.bin = out.event_data.bin;
    bit_beat.total = out.event_data.total;

    sec_beat = '0;
    sec_beat.hypothesis = out.event_data.result.hypothesis;
    sec_beat.best = ScoreW'(out.event_data.result.best);
    sec_beat.len = ScoreW'(out.event_data.len);
    sec_beat.second = ScoreW'(out.event_data.result.second);
    sec_beat.window = out.event_data.window;
  end

  assign record.valid = rst_n && records_left != '0;
  assign record.last = beat;
  assign record.ring = RING_SYM;
  assign record.data = !beat ? BEAT_W'(head) :
      !record_slot[SlotEvent] ? BEAT_W'(symbol_beat) :
      out.event_data.sec ? BEAT_W'(sec_beat) : BEAT_W'(bit_beat);

  // symbol link, one item a cycle
  // verilator lint_off UNUSEDSIGNAL
  sync_symbol_t symbol_item;
  // verilator lint_on UNUSEDSIGNAL

  assign symbol_item = item_slot[Slots-1] ? out.symbol[1] : out.symbol[0];

  sym_item_t link_item;
  logic link_valid;

  always_comb begin
    link_item = '0;
    link_item.ch = out.ch;
    link_item.gen = out.gen;
    if (!item_slot[0]) begin
      link_item.lobe = item_slot[Slots-1];
      link_item.polarity = symbol_item.polarity;
      link_item.sec_idx = symbol_item.sec_idx;
      link_item.index = symbol_item.index;
      link_item.value = symbol_item.value;
    end else begin
      link_item.flush = 1'b1;
    end
  end

  assign link_valid = rst_n && items_left != '0;
  assign symbols.valid = link_valid;
  assign symbols.item = link_item;

endmodule
