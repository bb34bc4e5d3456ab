module rb_host_ring_chk
  import rb_pkg::*;
#(
    parameter int unsigned FIFO_BEATS  = 256,
    parameter int unsigned OUTSTANDING = 4,
    parameter int unsigned PTR_W       = 9,
    parameter int unsigned SLOT_PTR_W  = 7,
    parameter int unsigned OUT_PTR_W   = 3,
    parameter int unsigned INDEX_W     = 28
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic                     in_last,
    // verilator lint_off UNUSEDSIGNAL
    // only the record header and the page offset of the issue pointer matter here
    input logic [       BEAT_W-1:0] in_data,
    input logic                     in_active_q,
    input logic                     store_beat,
    input logic                     length_push,
    input logic                     pop,
    input logic                     skip,
    input logic [BURST_BEATS_W-1:0] skip_beats,
    input logic [        PTR_W-1:0] occupancy,
    input logic [   SLOT_PTR_W-1:0] length_count,
    input logic [    OUT_PTR_W-1:0] out_count,
    input logic [        PTR_W-1:0] unread_q,
    input logic                     read_ack,
    input logic                     take_burst,
    input logic                     resp_valid,
    input logic [BURST_BEATS_W-1:0] pend_beats_q,
    input logic [      INDEX_W-1:0] issue_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     burst_ready,
    input logic [      INDEX_W-1:0] wr_index_q,
    input logic [      INDEX_W-1:0] mask_q,
    input logic [      INDEX_W-1:0] free_q,
    input logic                     stopped_q,
    input logic                     cfg_reset,
    input logic [BURST_BEATS_W-1:0] head_beats
);

  localparam int unsigned RecordSlots = FIFO_BEATS / 4;
  localparam int unsigned PageBeatW = AXI_PAGE_W - BEAT_OFFSET_W;
  localparam int unsigned PageBeats = 1 << PageBeatW;
  localparam int unsigned SeenW = REC_LENGTH_W + 1;

  // beat fifo
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= PTR_W'(FIFO_BEATS));

  a_store_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_beat |-> occupancy < PTR_W'(FIFO_BEATS));

  a_skip_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip |-> PTR_W'(skip_beats) <= occupancy && unread_q == '0);

  a_read_issued :
  assert property (@(posedge clk) disable iff (!rst_n) read_ack |-> unread_q != '0);

  a_unread_stored :
  assert property (@(posedge clk) disable iff (!rst_n) unread_q <= occupancy);

  // record lengths
  a_length_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) length_count <= SLOT_PTR_W'(RecordSlots));

  a_length_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> length_count != '0);

  a_length_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      length_push |-> length_count < SLOT_PTR_W'(RecordSlots));

  // outstanding bursts
  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_burst |-> out_count < OUT_PTR_W'(OUTSTANDING));

  a_out_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> out_count != '0);

  // burst shape at issue
  a_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_ready |-> pend_beats_q != '0 && pend_beats_q <= BURST_BEATS_W'(AXI_MAX_BEATS) &&
      {1'b0, issue_q[PageBeatW-1:0]} + (PageBeatW + 1)'(pend_beats_q) <=
      (PageBeatW + 1)'(PageBeats));

  // ring accounting: the write index trails the issue pointer by exactly the beats of the
  // bursts in flight, and no burst is issued past the space the host has freed
  logic [INDEX_W-1:0] flight_beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg_reset) begin
      flight_beats_q <= '0;
    end else begin
      flight_beats_q <= flight_beats_q + (take_burst ? INDEX_W'(pend_beats_q) : '0) -
          (resp_valid ? INDEX_W'(head_beats) : '0);
    end
  end

  a_ring_write_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stopped_q |-> ((issue_q - wr_index_q) & mask_q) == (flight_beats_q & mask_q))
  else
    $error(
        "write index %0d trails issue pointer %0d by other than the %0d beats in flight",
        wr_index_q,
        issue_q,
        flight_beats_q
    );

  a_ring_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_burst |-> INDEX_W'(pend_beats_q) <= free_q);

  // producer keeps to its header length
  logic [REC_LENGTH_W-1:0] expected_q;
  logic [SeenW-1:0] seen_q;
  // verilator lint_off UNUSEDSIGNAL
  rec_header_t header;
  // verilator lint_on UNUSEDSIGNAL

  assign header = rec_header_t'(in_data[$bits(rec_header_t)-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_q <= '0;
      seen_q <= '0;
    end else if (in_valid) begin
      if (!in_active_q) expected_q <= header.length_beats;
      seen_q <= in_last ? '0 : seen_q + SeenW'(1);
    end
  end

  a_record_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_last |->
      (in_active_q ? {1'b0, expected_q} : {1'b0, header.length_beats}) == seen_q + SeenW'(1));

endmodule
