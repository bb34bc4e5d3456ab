module rb_comb_chk
  import rb_pkg::*;
#(
    parameter int LANES = 8,
    parameter int SLOTS = 4,
    parameter int SLOT_INDEX_W = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic     [       LANES-1:0] lane_valid,
    input logic     [       LANES-1:0] lane_ready,
    input dump_t                       lane_dump   [LANES],
    input logic                        take,
    input logic     [        CH_W-1:0] taken_ch,
    input logic     [  SLOT_INDEX_W:0] write_ptr,
    input logic     [  SLOT_INDEX_W:0] read_ptr,
    input logic                        calc_valid,
    input logic     [SLOT_INDEX_W-1:0] calc_slot,
    input logic                        record_valid,
    input logic                        record_ready,
    input logic                        record_last,
    input ring_id_t                    record_ring,
    input logic     [      BEAT_W-1:0] record_data,
    input logic                        disc_valid,
    input logic                        disc_ready,
    input disc_t                       disc_data
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // lane handshakes and round robin
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    int passed_over;
    dump_t lane_payload;
    dump_t held_payload_q;
    logic held_q;

    assign lane_payload = lane_dump[lane];

    // the held dump is kept in a flop, because $stable of the 1,342-bit payload
    // misfired in one simulator while the payload was held
    always_ff @(posedge clk) begin
      held_q <= rst_n && lane_valid[lane] && !lane_ready[lane];
      held_payload_q <= lane_payload;
    end

    a_lane_hold :
    assert property (lane_valid[lane] && !lane_ready[lane] |=> lane_valid[lane]);
    a_lane_stable :
    assert property (held_q |-> lane_payload == held_payload_q);
    a_ready_needs_valid :
    assert property (lane_ready[lane] |-> lane_valid[lane]);

    always_ff @(posedge clk) begin
      if (!rst_n || !lane_valid[lane] || lane_ready[lane]) passed_over <= 0;
      else if (take) passed_over <= passed_over + 1;
    end

    a_fair :
    assert property (passed_over <= LANES - 1);
  end

  a_one_grant :
  assert property ($onehot0(lane_ready));

  // slot ring
  logic [SLOT_INDEX_W:0] occupancy;
  logic [SLOT_INDEX_W:0] done_ptr_q;

  assign occupancy = write_ptr - read_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) done_ptr_q <= '0;
    else if (calc_valid) done_ptr_q <= done_ptr_q + 1'b1;
  end

  a_no_overflow :
  assert property (take |-> occupancy < (SLOT_INDEX_W + 1)'(SLOTS));
  a_occupancy :
  assert property (occupancy <= (SLOT_INDEX_W + 1)'(SLOTS));
  a_results_in_order :
  assert property (calc_valid |-> calc_slot == done_ptr_q[SLOT_INDEX_W-1:0]);
  a_no_release_before_result :
  assert property (record_valid || disc_valid |-> done_ptr_q != read_ptr);

  // one dump of a channel inside the combiner, so a channel's order holds
  logic [MAX_CHANNELS-1:0] in_flight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      if (disc_valid && disc_ready) in_flight_q[disc_data.ch] <= 1'b0;
      if (take) in_flight_q[taken_ch] <= 1'b1;
    end
  end

  a_channel_once :
  assert property (take |-> !in_flight_q[taken_ch]);

  // record and discriminator handshakes
  int beat_count;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_count <= 0;
    else if (record_valid && record_ready) beat_count <= record_last ? 0 : beat_count + 1;
  end

  a_record_hold :
  assert property (record_valid && !record_ready |=> record_valid);
  a_record_stable :
  assert property (record_valid && !record_ready |=> $stable(
      record_data
  ) && $stable(
      record_last
  ) && $stable(
      record_ring
  ));
  a_record_length :
  assert property (record_valid |-> record_last == (beat_count == DUMP_BEATS - 1));
  a_record_ring :
  assert property (record_valid |-> record_ring == RING_DUMP);
  a_disc_hold :
  assert property (disc_valid && !disc_ready |=> disc_valid);
  a_disc_stable :
  assert property (disc_valid && !disc_ready |=> $stable(disc_data));

endmodule
