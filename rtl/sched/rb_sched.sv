module rb_sched
  import rb_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32
) (
    input logic clk,
    input logic rst_n,

    rb_job_if.sched         lane_job   [LANES],
    rb_writeback_if.sched   lane_wb    [LANES],
    rb_nco_update_if.sched  nco_update,
    rb_init_if.sched        loop_init,
    rb_ctl_if.sched         ctl,
    rb_chan_status_if.sched chan_status,
    rb_ring_status_if.user  ring_status,

    input  logic                                    enable,
    input  logic [    N_STREAMS-1:0][IF_RATE_W-1:0] if_rate,
    output logic [EVENT_COUNT_W-1:0]                late_count,
    output logic [EVENT_COUNT_W-1:0]                refused_start_count,
    output logic                                    irq_late,
    output logic                                    irq_restart,
    output logic                                    e5_active,

    // measurement views
    output logic    [L1_CHANNELS+E5_CHANNELS-1:0]              chan_live,
    output logic    [L1_CHANNELS+E5_CHANNELS-1:0][CHUNK_W-1:0] chan_next_chunk,
    output stream_t [L1_CHANNELS+E5_CHANNELS-1:0]              chan_stream,
    output logic    [L1_CHANNELS+E5_CHANNELS-1:0]              chan_ended
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int unsigned ChIdxW = Channels > 1 ? $clog2(Channels) : 1;

  // dispatch point of each stream: deadline less one worst-case job, in samples rounded up
  localparam int unsigned CyclesL1 = DEADLINE_L1_CYCLES / DEADLINE_FULL_SAMPLES;
  localparam int unsigned CyclesE5 = DEADLINE_E5_CYCLES / DEADLINE_FULL_SAMPLES;
  localparam int unsigned CyclesSideband = DEADLINE_E5_CYCLES / DEADLINE_SIDEBAND_SAMPLES;
  localparam int unsigned MarginL1 =
      DEADLINE_FULL_SAMPLES - (WORST_JOB_CYCLES + CyclesL1 - 1) / CyclesL1;
  localparam int unsigned MarginE5 =
      DEADLINE_FULL_SAMPLES - (WORST_JOB_CYCLES + CyclesE5 - 1) / CyclesE5;
  localparam int unsigned MarginSideband =
      DEADLINE_SIDEBAND_SAMPLES - (WORST_JOB_CYCLES + CyclesSideband - 1) / CyclesSideband;
  localparam logic [N_STREAMS-1:0][MARGIN_W-1:0] Margin = {
    MARGIN_W'(MarginSideband), MARGIN_W'(MarginSideband), MARGIN_W'(MarginE5), MARGIN_W'(MarginL1)
  };

  // lane ports
  logic       [LANES-1:0] job_valid;
  logic       [LANES-1:0] job_ready;
  job_t                   job_data;
  logic       [LANES-1:0] wb_valid;
  logic       [LANES-1:0] wb_ready;
  writeback_t             wb_data   [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_job[lane].valid = job_valid[lane];
    assign lane_job[lane].job   = job_data;
    assign job_ready[lane]      = lane_job[lane].ready;
    assign wb_valid[lane]       = lane_wb[lane].valid;
    assign wb_data[lane]        = lane_wb[lane].wb;
    assign lane_wb[lane].ready  = wb_ready[lane];
  end

  // ring state
  logic [N_STREAMS-1:0][SCOUNT_W-1:0] written;
  logic [N_STREAMS-1:0][TICK_LO_W-1:0] origin;
  logic [N_STREAMS-1:0][CHUNK_W-1:0] avail_q;
  logic [N_STREAMS-1:0] running_q;

  for (genvar stream = 0; stream < N_STREAMS; stream++) begin : g_stream
    assign written[stream] = ring_status.written[stream];
    assign origin[stream]  = ring_status.origin[stream][TICK_LO_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= '0;
    end else begin
      running_q <= ring_status.running;
    end
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      avail_q[stream] <= written[stream][SCOUNT_W-1:CHUNK_LOG2];
    end
  end

  // channel flags
  logic    [ Channels-1:0] active_q;
  logic    [ Channels-1:0] busy_q;
  logic    [ Channels-1:0] update_pending_q;
  logic    [ Channels-1:0] update_early_q;
  logic    [ Channels-1:0] commit_pending_q;
  logic    [ Channels-1:0] start_pending_q;
  logic    [ Channels-1:0] first_q;
  logic    [ Channels-1:0] split_q;
  logic    [ Channels-1:0] sideband_sel_q;
  logic    [ Channels-1:0] chunk_ready_q;
  logic    [ Channels-1:0] eligible;
  logic    [ Channels-1:0] restart_hit;
  logic    [    GEN_W-1:0] gen_q            [Channels];
  logic    [  CHUNK_W-1:0] next_chunk_q     [Channels];
  logic    [TICK_LO_W-1:0] key_q            [Channels];
  stream_t                 chan_lo          [Channels];
  stream_t                 chan_hi          [Channels];

  // channel views padded to every index, so that a read past the last channel gives zero in
  // simulation and netlist alike
  localparam int unsigned ChSlots = 2 ** ChIdxW;
  logic    [ChSlots-1:0] active_pad;
  logic    [ChSlots-1:0] busy_pad;
  logic    [ChSlots-1:0] update_pending_pad;
  logic    [ChSlots-1:0] commit_pending_pad;
  logic    [ChSlots-1:0] start_pending_pad;
  logic    [ChSlots-1:0] first_pad;
  logic    [  GEN_W-1:0] gen_pad            [ChSlots];
  logic    [CHUNK_W-1:0] next_chunk_pad     [ChSlots];
  stream_t               chan_lo_pad        [ChSlots];
  stream_t               chan_hi_pad        [ChSlots];

  assign active_pad         = ChSlots'(active_q);
  assign busy_pad           = ChSlots'(busy_q);
  assign update_pending_pad = ChSlots'(update_pending_q);
  assign commit_pending_pad = ChSlots'(commit_pending_q);
  assign start_pending_pad  = ChSlots'(start_pending_q);
  assign first_pad          = ChSlots'(first_q);

  for (genvar ch = 0; ch < ChSlots; ch++) begin : g_pad
    if (ch < Channels) begin : g_channel
      assign gen_pad[ch]        = gen_q[ch];
      assign next_chunk_pad[ch] = next_chunk_q[ch];
      assign chan_lo_pad[ch]    = chan_lo[ch];
      assign chan_hi_pad[ch]    = chan_hi[ch];
    end else begin : g_none
      assign gen_pad[ch]        = '0;
      assign next_chunk_pad[ch] = '0;
      assign chan_lo_pad[ch]    = STREAM_L1;
      assign chan_hi_pad[ch]    = STREAM_L1;
    end
  end

  // streams of each channel's lobes
  always_comb begin
    for (int ch = 0; ch < Channels; ch++) begin
      if (ch < L1_CHANNELS) begin
        chan_lo[ch] = STREAM_L1;
        chan_hi[ch] = STREAM_L1;
      end else if (ring_status.e5_mode == E5_FULL_BAND) begin
        chan_lo[ch] = STREAM_E5;
        chan_hi[ch] = STREAM_E5;
      end else if (split_q[ch]) begin
        chan_lo[ch] = STREAM_E5L;
        chan_hi[ch] = STREAM_E5U;
      end else begin
        chan_lo[ch] = sideband_sel_q[ch] ? STREAM_E5U : STREAM_E5L;
        chan_hi[ch] = sideband_sel_q[ch] ? STREAM_E5U : STREAM_E5L;
      end
      restart_hit[ch] = ring_status.restart[ch >= L1_CHANNELS] &&
          (active_q[ch] || start_pending_q[ch]);
    end
  end

  // eligibility
  always_ff @(posedge clk) begin
    for (int ch = 0; ch < Channels; ch++) begin
      chunk_ready_q[ch] <= running_q[chan_lo[ch]] && running_q[chan_hi[ch]] &&
          next_chunk_q[ch] < avail_q[chan_lo[ch]] && next_chunk_q[ch] < avail_q[chan_hi[ch]];
    end
  end

  assign eligible = active_q & ~busy_q & ~update_pending_q & ~commit_pending_q &
      ~start_pending_q & chunk_ready_q;

  logic            win_valid;
  logic [CH_W-1:0] win_ch;

  rb_sched_pick #(
      .CHANNELS(Channels),
      .KEY_W   (TICK_LO_W)
  ) u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .eligible (eligible),
      .key      (key_q),
      .win_valid(win_valid),
      .win_ch   (win_ch)
  );

  // dispatch recheck
  logic                  pick_valid_q;
  logic    [   CH_W-1:0] pick_ch_q;
  logic    [CHUNK_W-1:0] pick_chunk_q;
  stream_t               pick_lo_q;
  stream_t               pick_hi_q;
  logic                  pick_live;
  logic                  pick_complete;
  logic                  dispatch;
  logic                  job_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= win_valid;
    end
    pick_ch_q    <= win_ch;
    pick_chunk_q <= next_chunk_pad[win_ch[ChIdxW-1:0]];
    pick_lo_q    <= chan_lo_pad[win_ch[ChIdxW-1:0]];
    pick_hi_q    <= chan_hi_pad[win_ch[ChIdxW-1:0]];
  end

  assign pick_live = active_pad[pick_ch_q[ChIdxW-1:0]] && !busy_pad[pick_ch_q[ChIdxW-1:0]] && !update_pending_pad[pick_ch_q[ChIdxW-1:0]] &&
      !commit_pending_pad[pick_ch_q[ChIdxW-1:0]] && !start_pending_pad[pick_ch_q[ChIdxW-1:0]];
  assign pick_complete = running_q[pick_lo_q] && running_q[pick_hi_q] &&
      pick_chunk_q < avail_q[pick_lo_q] && pick_chunk_q < avail_q[pick_hi_q];
  assign dispatch = enable && pick_valid_q && pick_live && pick_complete && job_idle && |job_ready;

  // commands
  logic                       commit_accept;
  logic                       stop_fire;
  logic                       start_accept;
  logic                       start_refused;
  logic         [   CH_W-1:0] event_ch;
  logic         [CHUNK_W-1:0] start_chunk;
  logic                       store_valid;
  logic         [   CH_W-1:0] store_ch;
  chan_cfg_t                  store_cfg;
  logic                       commit_done;
  logic                       slot_write;
  logic         [   CH_W-1:0] slot_ch;
  nco_state_t                 slot_nco;
  lfsr_states_t               slot_lfsr;
  logic                       start_done;

  rb_sched_ctl #(
      .L1_CHANNELS(L1_CHANNELS),
      .E5_CHANNELS(E5_CHANNELS),
      .MARGIN     (Margin)
  ) u_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid          (ctl.req_valid),
      .req_op             (ctl.req_op),
      .req_ch             (ctl.req_ch),
      .req_cfg            (ctl.req_cfg),
      .req_start          (ctl.req_start),
      .req_ready          (ctl.req_ready),
      .resp_valid         (ctl.resp_valid),
      .resp_err           (ctl.resp_err),
      .chan_active        (active_q),
      .chan_start_pending (start_pending_q),
      .chan_busy          (busy_q),
      .chan_update_pending(update_pending_q),
      .chan_lo            (chan_lo),
      .chan_hi            (chan_hi),
      .chan_gen           (gen_q),
      .written            (written),
      .running            (ring_status.running),
      .restart            (ring_status.restart),
      .commit_accept      (commit_accept),
      .stop_fire          (stop_fire),
      .start_accept       (start_accept),
      .start_refused      (start_refused),
      .event_ch           (event_ch),
      .start_chunk        (start_chunk),
      .store_valid        (store_valid),
      .store_ch           (store_ch),
      .store_cfg          (store_cfg),
      .commit_done        (commit_done),
      .slot_write         (slot_write),
      .slot_ch            (slot_ch),
      .slot_nco           (slot_nco),
      .slot_lfsr          (slot_lfsr),
      .start_done         (start_done),
      .init_valid         (loop_init.valid),
      .init_ch            (loop_init.ch),
      .init_gen           (loop_init.gen),
      .init_carr_rate     (loop_init.carr_rate),
      .init_code_rate     (loop_init.code_rate),
      .init_ready         (loop_init.ready)
  );

  // context RAMs and lane ports
  logic            land_valid;
  logic [CH_W-1:0] land_ch;
  logic            land_boundary;
  logic            update_fire;
  logic            update_current;
  logic            update_ready;
  logic            init_fire;

  assign update_current   = nco_update.update.gen == gen_pad[nco_update.update.ch[ChIdxW-1:0]];
  assign update_fire      = nco_update.valid && update_ready;
  assign nco_update.ready = update_ready;
  assign init_fire        = loop_init.valid && loop_init.ready;

  rb_sched_ctx #(
      .LANES      (LANES),
      .L1_CHANNELS(L1_CHANNELS),
      .E5_CHANNELS(E5_CHANNELS)
  ) u_ctx (
      .clk           (clk),
      .rst_n         (rst_n),
      .dispatch_valid(dispatch),
      .dispatch_ch   (pick_ch_q),
      .dispatch_gen  (gen_pad[pick_ch_q[ChIdxW-1:0]]),
      .dispatch_chunk(pick_chunk_q),
      .dispatch_first(first_pad[pick_ch_q[ChIdxW-1:0]]),
      .dispatch_lo   (pick_lo_q),
      .dispatch_hi   (pick_hi_q),
      .job_idle      (job_idle),
      .job_valid     (job_valid),
      .job_data      (job_data),
      .job_ready     (job_ready),
      .wb_valid      (wb_valid),
      .wb_data       (wb_data),
      .wb_ready      (wb_ready),
      .land_valid    (land_valid),
      .land_ch       (land_ch),
      .land_boundary (land_boundary),
      .chan_gen      (gen_q),
      .commit_valid  (store_valid && !busy_pad[store_ch[ChIdxW-1:0]]),
      .commit_ch     (store_ch),
      .commit_cfg    (store_cfg),
      .commit_done   (commit_done),
      .start_valid   (slot_write),
      .start_ch      (slot_ch),
      .start_nco     (slot_nco),
      .start_lfsr    (slot_lfsr),
      .start_done    (start_done),
      .update_valid  (nco_update.valid),
      .update_write  (nco_update.update.write && update_current),
      .update_ch     (nco_update.update.ch),
      .update_ctl    (nco_update.update.ctl),
      .update_ready  (update_ready),
      .e5_mode       (ring_status.e5_mode),
      .if_rate       (if_rate)
  );

  // channel flag updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q         <= '0;
      busy_q           <= '0;
      update_pending_q <= '0;
      update_early_q   <= '0;
      commit_pending_q <= '0;
      start_pending_q  <= '0;
      first_q          <= '0;
      split_q          <= '0;
      sideband_sel_q   <= '0;
      for (int ch = 0; ch < Channels; ch++) begin
        gen_q[ch]        <= '0;
        next_chunk_q[ch] <= '0;
      end
    end else begin
      for (int ch = 0; ch < Channels; ch++) begin
        logic dispatched;
        logic landed;
        logic boundary;
        logic updated;
        logic initialized;
        logic committed;
        logic applied;
        logic started;
        logic stopped;

        dispatched  = dispatch && pick_ch_q == CH_W'(ch);
        landed      = land_valid && land_ch == CH_W'(ch);
        boundary    = landed && land_boundary;
        updated     = update_fire && nco_update.update.ch == CH_W'(ch);
        initialized = init_fire && loop_init.ch == CH_W'(ch);
        committed   = commit_accept && event_ch == CH_W'(ch);
        applied     = commit_done && store_ch == CH_W'(ch);
        started     = start_accept && event_ch == CH_W'(ch);
        stopped     = stop_fire && event_ch == CH_W'(ch);

        if (dispatched) begin
          busy_q[ch]       <= 1'b1;
          next_chunk_q[ch] <= pick_chunk_q + 1'b1;
          first_q[ch]      <= 1'b0;
        end
        if (landed) busy_q[ch] <= 1'b0;

        // an update may overtake the writeback that reports its boundary
        if (boundary && !updated) begin
          if (update_early_q[ch]) begin
            update_early_q[ch] <= 1'b0;
          end else begin
            update_pending_q[ch] <= 1'b1;
          end
        end
        if (updated && !boundary) begin
          if (update_pending_q[ch]) begin
            update_pending_q[ch] <= 1'b0;
          end else begin
            update_early_q[ch] <= 1'b1;
          end
        end
        if (initialized) update_pending_q[ch] <= 1'b1;

        if (committed) begin
          commit_pending_q[ch] <= 1'b1;
          split_q[ch]          <= ctl.req_cfg.lane.split;
          sideband_sel_q[ch]   <= ctl.req_cfg.lane.sideband_sel;
        end
        if (applied) commit_pending_q[ch] <= 1'b0;

        if (started) begin
          start_pending_q[ch] <= 1'b1;
          next_chunk_q[ch]    <= start_chunk;
          first_q[ch]         <= 1'b1;
        end
        if (updated && update_current && start_pending_q[ch] && !restart_hit[ch]) begin
          active_q[ch]        <= 1'b1;
          start_pending_q[ch] <= 1'b0;
        end

        if (stopped || restart_hit[ch]) begin
          active_q[ch]        <= 1'b0;
          start_pending_q[ch] <= 1'b0;
        end
        if (started || stopped || restart_hit[ch]) gen_q[ch] <= gen_q[ch] + 1'b1;
      end
    end
  end

  // dispatch keys
  logic                    key_request_q;
  logic    [     CH_W-1:0] key_request_ch_q;
  logic    [  CHUNK_W-1:0] key_request_chunk_q;
  stream_t                 key_request_stream_q;
  logic                    key_next_valid;
  logic    [     CH_W-1:0] key_next_ch;
  logic    [TICK_LO_W-1:0] key_next;
  logic                    key_start_valid;
  logic    [     CH_W-1:0] key_start_ch;
  logic    [TICK_LO_W-1:0] key_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_request_q <= 1'b0;
    end else begin
      key_request_q <= dispatch;
    end
    key_request_ch_q     <= pick_ch_q;
    key_request_chunk_q  <= pick_chunk_q + 1'b1;
    key_request_stream_q <= pick_lo_q;
  end

  rb_sched_key #(
      .MARGIN(Margin)
  ) u_key_next (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (key_request_q),
      .in_ch    (key_request_ch_q),
      .in_chunk (key_request_chunk_q),
      .in_stream(key_request_stream_q),
      .origin   (origin),
      .out_valid(key_next_valid),
      .out_ch   (key_next_ch),
      .out_key  (key_next)
  );

  rb_sched_key #(
      .MARGIN(Margin)
  ) u_key_start (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start_accept),
      .in_ch    (event_ch),
      .in_chunk (start_chunk),
      .in_stream(chan_lo_pad[event_ch[ChIdxW-1:0]]),
      .origin   (origin),
      .out_valid(key_start_valid),
      .out_ch   (key_start_ch),
      .out_key  (key_start)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < Channels; ch++) key_q[ch] <= '0;
    end else begin
      for (int ch = 0; ch < Channels; ch++) begin
        if (key_start_valid && key_start_ch == CH_W'(ch)) begin
          key_q[ch] <= key_start;
        end else if (key_next_valid && key_next_ch == CH_W'(ch)) begin
          key_q[ch] <= key_next;
        end
      end
    end
  end

  // late check
  logic                   transfer;
  stream_t                job_lo_q;
  stream_t                job_hi_q;
  logic    [SCOUNT_W-1:0] limit_lo_q;
  logic    [SCOUNT_W-1:0] limit_hi_q;
  logic                   late_check_q;
  logic    [SCOUNT_W-1:0] late_written_lo_q;
  logic    [SCOUNT_W-1:0] late_written_hi_q;
  logic                   late;

  assign transfer = |(job_valid & job_ready);

  always_ff @(posedge clk) begin
    if (dispatch) begin
      job_lo_q <= pick_lo_q;
      job_hi_q <= pick_hi_q;
    end
    limit_lo_q <= {job_data.chunk, CHUNK_LOG2'(0)} + SCOUNT_W'(Margin[job_lo_q]);
    limit_hi_q <= {job_data.chunk, CHUNK_LOG2'(0)} + SCOUNT_W'(Margin[job_hi_q]);
    late_written_lo_q <= written[job_lo_q];
    late_written_hi_q <= written[job_hi_q];
  end

  assign late = late_check_q &&
      (late_written_lo_q >= limit_lo_q || late_written_hi_q >= limit_hi_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_check_q        <= 1'b0;
      irq_late            <= 1'b0;
      irq_restart         <= 1'b0;
      late_count          <= '0;
      refused_start_count <= '0;
      e5_active           <= 1'b0;
    end else begin
      late_check_q <= transfer;
      irq_late     <= late;
      irq_restart  <= |restart_hit;
      if (late) late_count <= late_count + 1'b1;
      if (start_refused) refused_start_count <= refused_start_count + 1'b1;
      e5_active <= |((active_q | start_pending_q | busy_q) >> L1_CHANNELS);
    end
  end

  // measurement views: a run ends when its generation advances, and the pulse comes with the
  // first flags that show it
  always_comb begin
    for (int ch = 0; ch < Channels; ch++) begin
      chan_live[ch]       = active_q[ch] || start_pending_q[ch];
      chan_next_chunk[ch] = next_chunk_q[ch];
      chan_stream[ch]     = chan_lo[ch];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_ended <= '0;
    end else begin
      for (int ch = 0; ch < Channels; ch++) begin
        chan_ended[ch] <= ((start_accept || stop_fire) && event_ch == CH_W'(ch)) || restart_hit[ch];
      end
    end
  end

  // status lookup
  // verilator lint_off UNUSEDSIGNAL
  // a small build ignores the channel number's high bits
  logic [CH_W-1:0] status_ch;
  // verilator lint_on UNUSEDSIGNAL

  assign status_ch = chan_status.req_ch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_status.resp_valid <= 1'b0;
    end else begin
      chan_status.resp_valid <= chan_status.req_valid;
    end
    chan_status.active         <= active_pad[status_ch[ChIdxW-1:0]];
    chan_status.busy           <= busy_pad[status_ch[ChIdxW-1:0]];
    chan_status.update_pending <= update_pending_pad[status_ch[ChIdxW-1:0]];
    chan_status.commit_pending <= commit_pending_pad[status_ch[ChIdxW-1:0]];
    chan_status.start_pending  <= start_pending_pad[status_ch[ChIdxW-1:0]];
    chan_status.gen            <= gen_pad[status_ch[ChIdxW-1:0]];
    chan_status.next_chunk     <= next_chunk_pad[status_ch[ChIdxW-1:0]];
  end

endmodule
