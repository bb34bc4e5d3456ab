module rb_meas_epoch
  import rb_pkg::*;
#(
    parameter int unsigned CHANNELS = 80
) (
    input logic clk,
    input logic rst_n,

    // time and schedule
    input  logic                    time_valid,
    input  logic [      TICK_W-1:0] known_tick,
    input  logic                    periodic,
    input  logic [      TICK_W-1:0] next_instant,
    input  logic                    next_changed,
    input  logic                    command,
    input  logic [MEAS_BOUND_W-1:0] bound,
    output logic                    next_advance,

    // streams and channels
    input logic    [N_STREAMS-1:0][ TICK_W-1:0] origin,
    input logic    [N_STREAMS-1:0]              running,
    input logic    [ CHANNELS-1:0]              chan_live,
    input logic    [ CHANNELS-1:0][CHUNK_W-1:0] chan_next_chunk,
    input stream_t [ CHANNELS-1:0]              chan_stream,
    input logic    [ CHANNELS-1:0]              chan_ended,

    // job taken by a lane
    input logic job_valid,
    input job_t job,

    // capture of a member's job
    output logic                          capture_valid,
    input  logic                          capture_room,
    output logic    [   MEAS_EPOCH_W-1:0] capture_epoch,
    output stream_t                       capture_stream,
    output logic    [SAMPLE_OFFSET_W-1:0] capture_offset,
    output job_t                          capture_job,
    input  logic                          latch_idle,

    // epoch record
    output logic                    record_valid,
    input  logic                    record_ready,
    output logic [       SEQ_W-1:0] record_epoch,
    output logic [      TICK_W-1:0] record_instant,
    output logic                    record_bounded,
    output logic                    record_commanded,
    output logic [MAX_CHANNELS-1:0] record_reported,
    output logic [MAX_CHANNELS-1:0] record_absent,
    output logic [MAX_CHANNELS-1:0] record_missing,

    // status
    output logic                     open,
    output logic [ MEAS_EPOCH_W-1:0] epoch_count,
    output logic [EVENT_COUNT_W-1:0] skip_count,
    output logic [       TICK_W-1:0] last_instant
);

  localparam int unsigned SettleCycles = 4;
  localparam logic [TICK_W-1:0] CommandLead = TICK_W'(64);
  localparam logic [TICK_LO_W-1:0] DueLead = TICK_LO_W'('hFFFF_FFC0);
  localparam logic [TICK_LO_W-1:0] LateLead = TICK_LO_W'('hFFFF_FFE0);
  localparam int unsigned SettleW = $clog2(SettleCycles) + 1;
  localparam int unsigned StepW = 2;
  localparam int unsigned SkipEventsW = 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOCATE,
    ST_CHUNK,
    ST_MEMBERS,
    ST_COLLECT,
    ST_DRAIN,
    ST_RECORD
  } state_t;

  state_t state_q;

  // time to next instant
  logic [SettleW-1:0] settle_q;
  logic [TICK_LO_W:0] diff_lo_q;
  logic [TICK_HI_W-1:0] known_hi_q;
  logic [TICK_HI_W-1:0] next_hi_q;
  logic [TICK_HI_W-1:0] diff_hi_q;
  logic [TICK_LO_W-1:0] diff_lo_low_q;
  logic diff_valid_q;
  logic due;
  logic late;
  logic periodic_fire;
  logic command_ready;
  logic command_take;
  logic periodic_skip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_q <= SettleW'(SettleCycles);
      diff_valid_q <= 1'b0;
    end else begin
      if (next_changed || next_advance) settle_q <= SettleW'(SettleCycles);
      else if (settle_q != '0) settle_q <= settle_q - SettleW'(1);
      diff_valid_q <= settle_q == '0 && periodic && time_valid && !next_changed && !next_advance;
    end
    diff_lo_q <= {1'b0, known_tick[TICK_LO_W-1:0]} - {1'b0, next_instant[TICK_LO_W-1:0]};
    known_hi_q <= known_tick[TICK_W-1:TICK_LO_W];
    next_hi_q <= next_instant[TICK_W-1:TICK_LO_W];
    diff_hi_q <= known_hi_q - next_hi_q - TICK_HI_W'(diff_lo_q[TICK_LO_W]);
    diff_lo_low_q <= diff_lo_q[TICK_LO_W-1:0];
  end

  // due at K - NEXT >= -64 and late at K - NEXT >= -32, both signed
  assign due = !diff_hi_q[TICK_HI_W-1] || (diff_hi_q == '1 && diff_lo_low_q >= DueLead);
  assign late = !diff_hi_q[TICK_HI_W-1] || (diff_hi_q == '1 && diff_lo_low_q >= LateLead);
  assign periodic_fire = diff_valid_q && periodic && due && settle_q == '0 && !next_changed;
  assign periodic_skip = periodic_fire && (late || state_q != ST_IDLE);
  assign command_ready = state_q == ST_IDLE && time_valid;
  assign command_take = command && !periodic_fire && command_ready;
  assign next_advance = periodic_fire;

  // commanded instant
  logic [  TICK_LO_W:0] command_sum_q;
  logic [TICK_LO_W-1:0] command_lo_q;
  logic [TICK_HI_W-1:0] command_hi_q;

  always_ff @(posedge clk) begin
    command_sum_q <= {1'b0, known_tick[TICK_LO_W-1:0]} + {1'b0, CommandLead[TICK_LO_W-1:0]};
    command_lo_q  <= command_sum_q[TICK_LO_W-1:0];
    command_hi_q  <= known_hi_q + TICK_HI_W'(command_sum_q[TICK_LO_W]);
  end

  // epoch instant per stream
  logic [TICK_W-1:0] instant_q;
  logic commanded_q;
  logic [MEAS_EPOCH_W-1:0] epoch_q;
  logic [N_STREAMS-1:0][TICK_LO_W:0] rel_lo_q;
  logic [N_STREAMS-1:0][TICK_HI_W-1:0] rel_raw_hi_q;
  logic [N_STREAMS-1:0][TICK_HI_W-1:0] rel_hi_q;
  logic [N_STREAMS-1:0] stream_open_q;
  logic [N_STREAMS-1:0][CHUNK_W-1:0] stream_chunk_q;
  logic [N_STREAMS-1:0][SAMPLE_OFFSET_W-1:0] stream_offset_q;
  logic [StepW-1:0] step_q;
  logic [CHANNELS-1:0] pending_q;
  logic [CHANNELS-1:0] reported_q;
  logic [CHANNELS-1:0] absent_q;
  logic [CHANNELS-1:0] missing_q;
  logic [MEAS_BOUND_W-1:0] remain_q;
  logic bounded_q;
  logic expired_q;
  logic [SkipEventsW-1:0] skip_events_q;
  logic count_epoch_q;

  // chunk of a position
  function automatic logic two_ticks(stream_t stream);
    return stream != STREAM_E5;
  endfunction

  // reference stream of a job
  function automatic stream_t job_stream(band_t band, e5_mode_t e5_mode, logic split,
                                         logic sideband_sel);
    stream_t stream;
    if (band == BAND_L1) stream = STREAM_L1;
    else if (e5_mode == E5_FULL_BAND) stream = STREAM_E5;
    else if (!split && sideband_sel) stream = STREAM_E5U;
    else stream = STREAM_E5L;
    return stream;
  endfunction

  // job matching
  logic                           match_valid_q;
  job_t                           match_job_q;
  stream_t                        match_stream_q;
  logic                           match_member;
  logic                           match_hit;
  logic                           match_later;
  logic    [$clog2(CHANNELS)-1:0] match_index;
  logic    [         CHUNK_W-1:0] match_chunk;

  // padded to every index of the channel number, so that no read passes the end
  localparam int unsigned ChanSlots = 1 << CH_W;
  logic [ChanSlots-1:0] pending_pad;
  assign pending_pad = ChanSlots'(pending_q);

  always_ff @(posedge clk) begin
    if (!rst_n) match_valid_q <= 1'b0;
    else match_valid_q <= job_valid && state_q == ST_COLLECT;
    match_job_q <= job;
    match_stream_q <= job_stream(
        job.band, job.e5_mode, job.cfg.lane.split, job.cfg.lane.sideband_sel
    );
  end

  assign match_index = match_job_q.ch[$clog2(CHANNELS)-1:0];
  assign match_member = match_valid_q && pending_pad[match_job_q.ch];
  assign match_chunk = stream_chunk_q[match_stream_q];
  assign match_hit = match_member && match_job_q.chunk == match_chunk;
  assign match_later = match_member && match_job_q.chunk > match_chunk;

  // the outcome is applied a cycle later, which keeps the chunk compare off the flag writes
  logic                           apply_valid_q;
  logic                           apply_hit_q;
  logic                           apply_later_q;
  logic    [$clog2(CHANNELS)-1:0] apply_index_q;
  job_t                           apply_job_q;
  stream_t                        apply_stream_q;
  logic    [ SAMPLE_OFFSET_W-1:0] apply_offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_valid_q <= 1'b0;
      apply_hit_q   <= 1'b0;
      apply_later_q <= 1'b0;
    end else begin
      apply_valid_q <= match_valid_q;
      apply_hit_q   <= match_hit;
      apply_later_q <= match_later;
    end
    apply_index_q  <= match_index;
    apply_job_q    <= match_job_q;
    apply_stream_q <= match_stream_q;
    apply_offset_q <= stream_offset_q[match_stream_q];
  end

  assign capture_valid = apply_hit_q && capture_room;
  assign capture_epoch = epoch_q;
  assign capture_stream = apply_stream_q;
  assign capture_offset = apply_offset_q;
  assign capture_job = apply_job_q;

  // epoch sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      instant_q <= '0;
      commanded_q <= 1'b0;
      epoch_q <= '0;
      epoch_count <= '0;
      skip_count <= '0;
      skip_events_q <= '0;
      count_epoch_q <= 1'b0;
      last_instant <= '0;
      step_q <= '0;
      pending_q <= '0;
      reported_q <= '0;
      absent_q <= '0;
      missing_q <= '0;
      remain_q <= '0;
      bounded_q <= 1'b0;
      expired_q <= 1'b0;
    end else begin
      // the periodic skips and the epoch count add registered events, which keeps the due test
      // and the state decode off their carry chains
      skip_events_q <=
          SkipEventsW'(periodic_skip) + SkipEventsW'(command && periodic_fire && command_ready);
      count_epoch_q <= 1'b0;
      skip_count <= skip_count + EVENT_COUNT_W'(skip_events_q) +
          EVENT_COUNT_W'(command && !command_ready);
      if (count_epoch_q) epoch_count <= epoch_count + MEAS_EPOCH_W'(1);

      case (state_q)
        ST_IDLE: begin
          step_q <= '0;
          if (periodic_fire && !periodic_skip) begin
            instant_q <= next_instant;
            commanded_q <= 1'b0;
            state_q <= ST_LOCATE;
          end else if (command_take) begin
            instant_q <= {command_hi_q, command_lo_q};
            commanded_q <= 1'b1;
            state_q <= ST_LOCATE;
          end
        end

        // instant less origin
        ST_LOCATE: begin
          step_q <= step_q + StepW'(1);
          if (step_q == StepW'(1)) begin
            epoch_q <= epoch_count;
            count_epoch_q <= 1'b1;
            last_instant <= instant_q;
            state_q <= ST_CHUNK;
          end
        end

        ST_CHUNK: begin
          state_q <= ST_MEMBERS;
        end

        ST_MEMBERS: begin
          for (int ch = 0; ch < CHANNELS; ch++) begin
            pending_q[ch] <= chan_live[ch] && stream_open_q[chan_stream[ch]] &&
                chan_next_chunk[ch] <= stream_chunk_q[chan_stream[ch]];
          end
          reported_q <= '0;
          absent_q <= '0;
          missing_q <= '0;
          remain_q <= bound;
          bounded_q <= 1'b0;
          expired_q <= 1'b0;
          state_q <= ST_COLLECT;
        end

        ST_COLLECT: begin
          remain_q  <= remain_q == '0 ? '0 : remain_q - MEAS_BOUND_W'(1);
          expired_q <= remain_q <= MEAS_BOUND_W'(1);
          for (int ch = 0; ch < CHANNELS; ch++) begin
            if (pending_q[ch] && chan_ended[ch]) begin
              pending_q[ch] <= 1'b0;
              absent_q[ch]  <= 1'b1;
            end
          end
          // a job taken before the run ended stands against that channel's end
          if (apply_hit_q || apply_later_q) begin
            pending_q[apply_index_q]  <= 1'b0;
            absent_q[apply_index_q]   <= apply_later_q;
            reported_q[apply_index_q] <= apply_hit_q && capture_room;
            missing_q[apply_index_q]  <= apply_hit_q && !capture_room;
          end
          if (pending_q == '0 && !match_valid_q && !apply_valid_q) begin
            state_q <= ST_DRAIN;
          end else if (expired_q) begin
            missing_q <= missing_q | pending_q;
            pending_q <= '0;
            bounded_q <= 1'b1;
            state_q   <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (latch_idle) state_q <= ST_RECORD;
        end

        ST_RECORD: begin
          if (record_ready) state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // instant against each stream origin
  always_ff @(posedge clk) begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      rel_lo_q[stream] <= {1'b0, instant_q[TICK_LO_W-1:0]} - {1'b0, origin[stream][TICK_LO_W-1:0]};
      rel_raw_hi_q[stream] <= instant_q[TICK_W-1:TICK_LO_W] - origin[stream][TICK_W-1:TICK_LO_W];
      rel_hi_q[stream] <= rel_raw_hi_q[stream] - TICK_HI_W'(rel_lo_q[stream][TICK_LO_W]);
      if (state_q == ST_CHUNK) begin
        stream_open_q[stream] <= running[stream] && !rel_hi_q[stream][TICK_HI_W-1];
        if (two_ticks(stream_t'(stream))) begin
          stream_chunk_q[stream] <= {
            rel_hi_q[stream][SAMPLE_OFFSET_W-1:0], rel_lo_q[stream][TICK_LO_W-1:SAMPLE_OFFSET_W]
          };
          stream_offset_q[stream] <= rel_lo_q[stream][SAMPLE_OFFSET_W-1:0];
        end else begin
          stream_chunk_q[stream] <= {
            rel_hi_q[stream][CHUNK_LOG2-1:0], rel_lo_q[stream][TICK_LO_W-1:CHUNK_LOG2]
          };
          stream_offset_q[stream] <= {1'b0, rel_lo_q[stream][9:0]};
        end
      end
    end
  end

  assign open = state_q != ST_IDLE;

  // epoch record
  assign record_valid = state_q == ST_RECORD;
  assign record_epoch = epoch_q[SEQ_W-1:0];
  assign record_instant = instant_q;
  assign record_bounded = bounded_q;
  assign record_commanded = commanded_q;
  assign record_reported = MAX_CHANNELS'(reported_q);
  assign record_absent = MAX_CHANNELS'(absent_q);
  assign record_missing = MAX_CHANNELS'(missing_q);

endmodule
