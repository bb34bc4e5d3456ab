module rb_sym_link_chk
  import rb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   set_taken,
    input logic                   set_out,
    input logic                   set_data_en,
    input logic                   update_taken,
    input logic      [  CH_W-1:0] update_ch,
    input logic                   link_valid,
    input sym_item_t              link_item,
    input logic      [       2:0] link_grant,
    input logic                   record_valid,
    input logic                   record_ready,
    input logic                   record_last,
    input logic      [BEAT_W-1:0] record_data
);

  localparam int unsigned FlagEvent = 0;
  localparam int unsigned FlagStream = 3;

  typedef struct packed {
    logic [BEAT_W-112-1:0] reserved_b;
    logic [SCOUNT_W-1:0]   index;
    logic [1:0]            reserved_a;
    logic                  polarity;
    logic [SEC_IDX_W-1:0]  sec_idx;
    logic [7:0]            len;
    logic [SYM_SUM_W-1:0]  data;
    logic [SYM_SUM_W-1:0]  pilot;
  } symbol_beat_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // records on or off for the update that the unit holds, paired as the unit pairs them
  logic pending_q;
  logic pending_out_q;
  logic pending_data_en_q;
  logic held_out_q;
  logic held_data_en_q;
  logic [CH_W-1:0] held_ch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (set_taken) begin
      pending_q <= 1'b1;
    end else if (update_taken) begin
      pending_q <= 1'b0;
    end
    if (set_taken) begin
      pending_out_q <= set_out;
      pending_data_en_q <= set_data_en;
    end
    if (update_taken) begin
      held_out_q <= pending_q && pending_out_q;
      held_data_en_q <= pending_data_en_q;
      held_ch_q <= update_ch;
    end
  end

  // link symbols waiting for their records, per channel
  sym_item_t expected[MAX_CHANNELS][$];
  int expected_total;
  rec_header_t header_q;
  // verilator lint_off UNUSEDSIGNAL
  // the fields that the link also carries
  rec_header_t header;
  symbol_beat_t detail;
  logic symbol_record;
  logic item_now;
  logic head_now;
  sym_item_t head;
  // verilator lint_on UNUSEDSIGNAL
  logic head_valid;
  logic head_match;

  always_comb begin
    header = header_q;
    detail = symbol_beat_t'(record_data);
    symbol_record = record_valid && record_ready && record_last && !header.flags[FlagEvent];
    item_now = link_valid && !link_item.flush && held_out_q;
    head_now = 1'b0;
    head = '0;
    head_valid = 1'b0;
    if (expected[header.ch].size() != 0) begin
      head = expected[header.ch][0];
      head_valid = 1'b1;
    end else if (item_now && link_item.ch == header.ch) begin
      head = link_item;
      head_valid = 1'b1;
      head_now = 1'b1;
    end
    head_match = head.gen == header.gen && head.lobe == header.flags[FlagStream] &&
        head.value == (held_data_en_q ? detail.data : detail.pilot) &&
        head.index == detail.index && head.sec_idx == detail.sec_idx &&
        head.polarity == detail.polarity;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < MAX_CHANNELS; ch++) expected[ch].delete();
      expected_total <= 0;
    end else begin
      if (link_valid && link_item.flush) begin
        expected_total <= expected_total - expected[link_item.ch].size();
        expected[link_item.ch].delete();
      end else if (item_now && !(symbol_record && head_now)) begin
        expected[link_item.ch].push_back(link_item);
        expected_total <= expected_total + 1 - int'(symbol_record && head_valid);
      end else if (symbol_record && head_valid) begin
        expected_total <= expected_total - 1;
      end
      if (symbol_record && head_valid && !head_now) void'(expected[header.ch].pop_front());
    end
    if (record_valid && record_ready && !record_last) header_q <= rec_header_t'(record_data[63:0]);
  end

  // every symbol record matches the channel's next link symbol
  a_record_matches_link :
  assert property (symbol_record |-> head_valid && head_match);

  // and every link symbol of a channel with records on has its record before the next update
  a_records_complete :
  assert property (update_taken |-> expected_total == 0);

  // link items belong to the update held, one at a time, none in reset
  a_link_channel :
  assert property (link_valid |-> link_item.ch == held_ch_q);
  a_link_one_item :
  assert property ($onehot0(link_grant));
  a_link_flush_bare :
  assert property (link_valid && link_item.flush |->
                   !link_item.lobe && !link_item.polarity && link_item.sec_idx == '0 &&
                   link_item.index == '0 && link_item.value == '0);
  a_link_idle_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !link_valid);

endmodule
