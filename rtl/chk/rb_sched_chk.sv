module rb_sched_chk
  import rb_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32,
    parameter int unsigned COMMIT_WAIT = 8 * LANES + 12
) (
    input logic clk,
    input logic rst_n,

    input logic       [LANES-1:0] job_valid,
    input logic       [LANES-1:0] job_ready,
    input job_t                   job_data,
    input logic       [LANES-1:0] wb_valid,
    input logic       [LANES-1:0] wb_ready,
    input writeback_t             wb_data  [LANES],

    input logic                     update_valid,
    input logic                     update_ready,
    input nco_update_t              update_data,
    input logic                     init_valid,
    input logic                     init_ready,
    input logic        [  CH_W-1:0] init_ch,
    input logic        [ GEN_W-1:0] init_gen,
    input logic        [RATE_W-1:0] init_carr_rate,
    input logic        [RATE_W-1:0] init_code_rate,
    input logic                     req_valid,
    input logic                     req_ready,
    input logic                     resp_valid,

    input logic dispatch,
    input logic [CH_W-1:0] pick_ch,
    input logic land_valid,
    input logic [CH_W-1:0] land_ch,
    input logic [L1_CHANNELS+E5_CHANNELS-1:0] active,
    input logic [L1_CHANNELS+E5_CHANNELS-1:0] busy,
    input logic [L1_CHANNELS+E5_CHANNELS-1:0] update_pending,
    input logic [L1_CHANNELS+E5_CHANNELS-1:0] update_early,
    input logic [L1_CHANNELS+E5_CHANNELS-1:0] commit_pending,
    input logic [L1_CHANNELS+E5_CHANNELS-1:0] start_pending,
    input logic store_valid,
    input logic [CH_W-1:0] store_ch,
    input logic commit_accept,
    input logic commit_done,
    input logic [N_STREAMS-1:0][SCOUNT_W-1:0] written,
    input stream_t job_lo,
    input stream_t job_hi,
    input logic [GEN_W-1:0] gen[L1_CHANNELS+E5_CHANNELS],
    input logic [L1_CHANNELS+E5_CHANNELS-1:0] eligible,
    input logic [TICK_LO_W-1:0] key[L1_CHANNELS+E5_CHANNELS],
    input logic win_valid,
    input logic [CH_W-1:0] win_ch,
    input logic [TICK_LO_W-1:0] win_key
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int unsigned LaneJobsW = $clog2(LANE_JOBS + 1);

  // job port
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(job_valid))
  else $error("job offered to more than one lane");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [LaneJobsW-1:0] held_q;

    assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[lane] && !job_ready[lane] |=> job_valid[lane] && $stable(
        job_data
    ))
    else $error("lane %0d job dropped or changed while stalled", lane);

    // the previous cycle's word is kept by hand, because one simulator
    // misreads $stable of a struct taken from an unpacked array port
    writeback_t lane_wb_q;
    logic       wb_stalled_q;

    always_ff @(posedge clk) begin
      lane_wb_q <= wb_data[lane];
      wb_stalled_q <= wb_valid[lane] && !wb_ready[lane];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        wb_stalled_q |-> wb_valid[lane] && wb_data[lane] == lane_wb_q)
    else $error("lane %0d writeback dropped or changed while stalled", lane);

    assert property (@(posedge clk) disable iff (!rst_n) wb_ready[lane] |-> wb_valid[lane])
    else $error("lane %0d writeback ready without valid", lane);

    // jobs held by the lane, never more than one running and one queued
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q <= '0;
      end else begin
        held_q <= held_q + LaneJobsW'(job_valid[lane] && job_ready[lane]) -
            LaneJobsW'(wb_valid[lane] && wb_ready[lane]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[lane] && job_ready[lane] |-> held_q < LaneJobsW'(LANE_JOBS))
    else $error("lane %0d given a third job", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        wb_valid[lane] && wb_ready[lane] |-> held_q != '0 ||
        (job_valid[lane] && job_ready[lane]))
    else $error("lane %0d wrote back a job it never held", lane);
  end

  // exclusive ownership at the lane ports: a lane holds each job from its handshake
  // until its writeback, and no job goes out for a channel that any lane holds
  logic [LaneJobsW-1:0] owner_count_q[LANES];
  logic [CH_W-1:0] owner_ch_q[LANES][LANE_JOBS];
  logic [Channels-1:0] owned;
  localparam int unsigned OwnerIdxW = Channels > 1 ? $clog2(Channels) : 1;

  always_comb begin
    owned = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int entry = 0; entry < LANE_JOBS; entry++) begin
        if (entry < int'(owner_count_q[lane]) && int'(owner_ch_q[lane][entry]) < Channels)
          owned[owner_ch_q[lane][entry][OwnerIdxW-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) owner_count_q[lane] <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [CH_W-1:0] kept[LANE_JOBS];
        logic [LaneJobsW-1:0] count;
        kept  = owner_ch_q[lane];
        count = owner_count_q[lane];
        if (wb_valid[lane] && wb_ready[lane] && count != '0) begin
          kept[0] = kept[1];
          count   = count - LaneJobsW'(1);
        end
        if (job_valid[lane] && job_ready[lane] && count != LaneJobsW'(LANE_JOBS)) begin
          kept[count[0]] = job_data.ch;
          count = count + LaneJobsW'(1);
        end
        owner_ch_q[lane] <= kept;
        owner_count_q[lane] <= count;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      |(job_valid & job_ready) |-> int'(job_data.ch) < Channels && !owned[job_data.ch[OwnerIdxW-1:0]])
  else $error("job for channel %0d while a lane holds it", job_data.ch);

  // loop ports
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && !update_ready |=> update_valid && $stable(
      update_data
  ))
  else $error("update dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid && !init_ready |=> init_valid &&
      $stable(
      {init_ch, init_gen, init_carr_rate, init_code_rate}
  ))
  else $error("initialization dropped or changed while stalled");

  // one command outstanding, answered once
  logic outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (req_valid && req_ready) begin
      outstanding_q <= 1'b1;
    end else if (resp_valid) begin
      outstanding_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready |-> !outstanding_q)
  else $error("command taken while another is outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> outstanding_q)
  else $error("answer without a command");

  assert property (@(posedge clk) disable iff (!rst_n) commit_accept |-> !store_valid)
  else $error("pending commit store overwritten");

  // a pending commit is written within COMMIT_WAIT cycles once no lane holds its channel; the
  // default holds while no lane hands back two jobs during one wait, as lanes whose jobs outlast
  // the bound never do
  localparam int unsigned CommitWaitW = $clog2(COMMIT_WAIT + 1);

  logic [$clog2(Channels)-1:0] store_index;
  logic                        commit_free;
  logic [     CommitWaitW-1:0] commit_wait_q;

  assign store_index = store_ch[$clog2(Channels)-1:0];
  assign commit_free = store_valid && !(int'(store_index) < Channels && busy[store_index]);

  always_ff @(posedge clk) begin
    if (!rst_n || !commit_free || commit_done) begin
      commit_wait_q <= '0;
    end else if (commit_wait_q != CommitWaitW'(COMMIT_WAIT)) begin
      commit_wait_q <= commit_wait_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) commit_wait_q < CommitWaitW'(COMMIT_WAIT))
  else $error("commit of channel %0d not written once its channel was free", store_ch);

  // exclusive ownership and eligibility at dispatch
  logic [$clog2(Channels)-1:0] pick_index;
  logic [$clog2(Channels)-1:0] land_index;

  assign pick_index = pick_ch[$clog2(Channels)-1:0];
  assign land_index = land_ch[$clog2(Channels)-1:0];

  assert property (@(posedge clk) disable iff (!rst_n) dispatch |-> !busy[pick_index])
  else $error("channel %0d dispatched while a lane holds it", pick_ch);

  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch |-> active[pick_index] && !update_pending[pick_index] &&
      !commit_pending[pick_index] && !start_pending[pick_index])
  else $error("channel %0d dispatched while not eligible", pick_ch);

  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> busy[land_index])
  else $error("writeback of channel %0d that no lane holds", land_ch);

  assert property (@(posedge clk) disable iff (!rst_n) |job_valid |-> busy[job_data.ch[$clog2(
      Channels
  )-1:0]])
  else $error("job offered for a channel not marked busy");

  assert property (@(posedge clk) disable iff (!rst_n)
      |(job_valid & job_ready) && job_data.gen == gen[job_data.ch[$clog2(
      Channels
  )-1:0]] |-> written[job_lo][SCOUNT_W-1:CHUNK_LOG2] > job_data.chunk &&
      written[job_hi][SCOUNT_W-1:CHUNK_LOG2] > job_data.chunk)
  else
    $error(
        "chunk %0d of channel %0d dispatched before it was complete", job_data.chunk, job_data.ch
    );

  // flag invariants
  assert property (@(posedge clk) disable iff (!rst_n) (active & start_pending) == '0)
  else $error("channel both active and start-pending");

  assert property (@(posedge clk) disable iff (!rst_n) (update_early & ~busy) == '0)
  else $error("early update recorded for a channel no lane holds");

  assert property (@(posedge clk) disable iff (!rst_n) (update_early & update_pending) == '0)
  else $error("early update and pending update together");

  // selection tree: the winner is a channel that was eligible when the leaves were loaded,
  // PickDelay cycles earlier, with its key of then, and no channel eligible then is earlier
  localparam int unsigned PickDelay = (Channels > 1 ? $clog2(Channels) : 1) + 1;
  localparam logic [TICK_LO_W-1:0] KeyWindow = TICK_LO_W'(1) << (TICK_LO_W - 2);

  logic [        Channels-1:0] eligible_then_q[PickDelay];
  logic [       TICK_LO_W-1:0] key_then_q     [PickDelay] [Channels];
  logic [       PickDelay-1:0] live_q;
  logic [        Channels-1:0] eligible_then;
  logic [       TICK_LO_W-1:0] key_then       [ Channels];
  logic [$clog2(Channels)-1:0] win_index;
  logic                        tree_full;

  always_ff @(posedge clk) begin
    eligible_then_q[0] <= eligible;
    key_then_q[0] <= key;
    live_q[0] <= rst_n;
    for (int stage = 1; stage < PickDelay; stage++) begin
      eligible_then_q[stage] <= eligible_then_q[stage-1];
      key_then_q[stage] <= key_then_q[stage-1];
      live_q[stage] <= live_q[stage-1] && rst_n;
    end
  end

  assign eligible_then = eligible_then_q[PickDelay-1];
  assign key_then = key_then_q[PickDelay-1];
  assign win_index = win_ch[$clog2(Channels)-1:0];
  assign tree_full = &live_q;

  assert property (@(posedge clk) disable iff (!rst_n) tree_full |-> win_valid == |eligible_then)
  else $error("selection tree lost or invented a candidate");

  assert property (@(posedge clk) disable iff (!rst_n)
      tree_full && win_valid |-> int'(win_ch) < Channels && eligible_then[win_index] &&
      win_key == key_then[win_index])
  else $error("selection tree picked channel %0d, not eligible with that key", win_ch);

  for (genvar ch = 0; ch < Channels; ch++) begin : g_pick_order
    logic [TICK_LO_W-1:0] lead;

    assign lead = win_key - key_then[ch];

    assert property (@(posedge clk) disable iff (!rst_n)
        tree_full && win_valid && eligible_then[ch] |-> lead == '0 || lead >= KeyWindow)
    else $error("selection tree passed over channel %0d with an earlier key", ch);
  end

endmodule
