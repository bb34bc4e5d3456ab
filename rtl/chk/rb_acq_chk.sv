module rb_acq_chk
  import rb_pkg::*;
  import rb_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     reg_req_valid,
    input logic                     reg_req_ready,
    input logic                     reg_resp_valid,
    input logic                     snap_req_valid,
    input logic                     snap_req_ready,
    input stream_t                  snap_req_stream,
    input logic    [    WPOS_W-1:0] snap_req_wpos,
    input logic                     snap_resp_valid,
    input logic                     chip_req_valid,
    input logic                     chip_req_ready,
    input logic    [CHIP_IDX_W-1:0] chip_req_start,
    input logic                     chip_beat_valid,
    input logic                     chip_beat_last,
    input logic                     record_valid,
    input logic                     record_ready,
    input logic                     record_last,
    input logic    [    BEAT_W-1:0] record_data,
    input logic                     irq_done,
    input logic                     busy,
    input logic                     snapshot_active,
    input logic                     acc_en,
    input logic                     spectrum_sum_access,
    input logic                     offer_valid,
    input logic                     frame_valid,
    input logic                     frame_start,
    input logic                     fft_advance,
    input logic    [  FFT_LOG2-1:0] fft_in_pos,
    input logic                     feed_running,
    input logic    [  FFT_LOG2-1:0] feed_pos
);

  localparam int unsigned RingCredits = 2;
  localparam int unsigned FrameSlots = 4;
  localparam int unsigned FeedStages = 4;

  int unsigned snap_outstanding;
  int unsigned frames_in_flight;
  logic chip_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_outstanding <= 0;
      frames_in_flight <= 0;
      chip_window <= 1'b0;
    end else begin
      snap_outstanding <= snap_outstanding + int'(snap_req_valid && snap_req_ready) -
          int'(snap_resp_valid);
      frames_in_flight <= frames_in_flight + int'(frame_valid) - int'(frame_start);
      if (chip_req_valid && chip_req_ready) chip_window <= 1'b1;
      else if (chip_beat_valid && chip_beat_last) chip_window <= 1'b0;
    end
  end

  // register bus: one answer a cycle after each access
  a_reg_answer :
  assert property (@(posedge clk) disable iff (!rst_n) reg_resp_valid == $past(
      reg_req_valid && reg_req_ready
  ))
  else $error("acq: register answer not one cycle after its access");

  // snapshot port
  a_snap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_req_valid && !snap_req_ready |=> snap_req_valid && $stable(
      snap_req_stream
  ) && $stable(
      snap_req_wpos
  ))
  else $error("acq: snapshot request dropped or changed before it was taken");

  a_snap_credits :
  assert property (@(posedge clk) disable iff (!rst_n) snap_outstanding <= RingCredits)
  else $error("acq: more than two snapshot reads outstanding");

  a_snap_answered :
  assert property (@(posedge clk) disable iff (!rst_n) snap_resp_valid |-> snap_outstanding > 0)
  else $error("acq: ring answer without a snapshot read");

  // code port
  a_chip_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      chip_req_valid && !chip_req_ready |=> chip_req_valid && $stable(
      chip_req_start
  ))
  else $error("acq: chip request dropped or changed before it was taken");

  a_chip_one_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      chip_req_valid && chip_req_ready |-> !chip_window || (chip_beat_valid && chip_beat_last))
  else $error("acq: second chip window requested while one is in progress");

  // records
  a_record_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !record_ready |=> record_valid && $stable(
      record_data
  ) && $stable(
      record_last
  ))
  else $error("acq: record beat dropped or changed before it was taken");

  a_irq_with_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_done |-> record_valid && record_ready && record_last)
  else $error("acq: done interrupt without the record's last beat");

  a_snapshot_busy :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_active |-> busy)
  else $error("acq: snapshot flag while idle");

  // search invariants
  a_sum_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(acc_en && spectrum_sum_access))
  else $error("acq: inverse feed and spectrum sum meet on the sum memory");

  a_offer_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid |=> !offer_valid)
  else $error("acq: cells offered in consecutive cycles");

  a_frame_slots :
  assert property (@(posedge clk) disable iff (!rst_n) frames_in_flight <= FrameSlots)
  else $error("acq: frame descriptor queue overflow");

  a_feed_continuous :
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_running |-> ##FeedStages fft_advance && fft_in_pos == $past(
      feed_pos, FeedStages
  ))
  else $error("acq: transform input stalled or out of frame step with the sequencer");

endmodule
