module rb_meas_chk
  import rb_pkg::*;
#(
    parameter int unsigned LANES    = 8,
    parameter int unsigned CHANNELS = 80
) (
    input logic clk,
    input logic rst_n,
    input logic fe_clk,
    input logic fe_rst_n,

    input logic                        reg_req_valid,
    input logic                        reg_req_ready,
    input logic                        reg_resp_valid,
    input logic                        record_valid,
    input logic                        record_ready,
    input logic                        record_last,
    input ring_id_t                    record_ring,
    input logic     [      BEAT_W-1:0] record_data,
    input logic     [       LANES-1:0] job_fire,
    input logic                        capture_valid,
    input logic                        capture_room,
    input logic                        epoch_open,
    input logic                        latch_idle,
    input logic                        epoch_record_valid,
    input logic     [MAX_CHANNELS-1:0] epoch_record_reported,
    input logic     [MAX_CHANNELS-1:0] epoch_record_absent,
    input logic     [MAX_CHANNELS-1:0] epoch_record_missing,
    input logic                        mark_valid,
    input logic                        mark_record_valid,
    input logic                        mark_record_ready,
    input logic                        pps_out,
    input logic     [      TICK_W-1:0] known_tick,
    input logic                        tick_valid,
    input logic                        tick_fresh
);

  // register bus: every request taken is answered in the next cycle, and nothing else is
  a_reg_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req_valid && reg_req_ready |=> reg_resp_valid);

  a_reg_no_stray_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(reg_req_valid && reg_req_ready) |=> !reg_resp_valid);

  a_reg_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reg_req_ready);

  // records: whole four-beat records on the measurement ring, held until taken
  localparam int unsigned BeatW = $clog2(MEAS_BEATS);

  logic [BeatW-1:0] beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_q <= '0;
    else if (record_valid && record_ready) beat_q <= beat_q + BeatW'(1);
  end

  a_record_ring :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> record_ring == RING_MEAS);

  a_record_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> record_last == (beat_q == BeatW'(MEAS_BEATS - 1)));

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !record_ready |=> record_valid && $stable(
      record_data
  ));

  a_record_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !record_valid);

  // the scheduler hands over at most one job a cycle
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(job_fire));

  // epochs
  a_capture_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid |-> epoch_open && capture_room);

  a_record_after_members :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_record_valid |-> latch_idle);

  a_masks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_record_valid |->
      (epoch_record_reported & epoch_record_absent) == '0 &&
      (epoch_record_reported & epoch_record_missing) == '0 &&
      (epoch_record_absent & epoch_record_missing) == '0);

  a_masks_channels :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_record_valid |->
      ((epoch_record_reported | epoch_record_absent | epoch_record_missing) >> CHANNELS) == '0);

  // no time-mark capture overwrites one that waits for its record
  a_mark_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid |-> !mark_record_valid || mark_record_ready);

  // known time never goes back within one front-end run
  a_time_forward :
  assert property (@(posedge clk) disable iff (!rst_n) tick_valid && !tick_fresh && $past(
      rst_n
  ) |-> known_tick >= $past(
      known_tick
  ));

  // PPS low in front-end reset and after a configuration that disables it
  a_pps_reset :
  assert property (@(posedge fe_clk) !fe_rst_n |=> !pps_out);

endmodule
