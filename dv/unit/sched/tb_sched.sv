module tb_sched
  import rb_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int unsigned StartWindow = 1 << START_WINDOW_LOG2;
  localparam int unsigned CommitSlack = 16;
  localparam int unsigned StopSlack = 16;

  // dispatch point of each stream in samples past the chunk start
  localparam int unsigned MarginL1 = 12288 - 55;
  localparam int unsigned MarginE5 = 12288 - 109;
  localparam int unsigned MarginSideband = 6144 - 55;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // unit under test
  rb_job_if job_if[LANES] ();
  rb_writeback_if wb_if[LANES] ();
  rb_nco_update_if update_if ();
  rb_init_if init_if ();
  rb_ctl_if ctl_if ();
  rb_chan_status_if status_if ();
  rb_ring_status_if ring_if ();

  logic [N_STREAMS-1:0][IF_RATE_W-1:0] if_rate;
  logic [         31:0]                late_count;
  logic [         31:0]                refused_start_count;
  logic                                irq_late;
  logic                                irq_restart;
  logic                                e5_active;

  rb_sched #(
      .LANES      (LANES),
      .L1_CHANNELS(L1_CHANNELS),
      .E5_CHANNELS(E5_CHANNELS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lane_job           (job_if),
      .lane_wb            (wb_if),
      .nco_update         (update_if),
      .loop_init          (init_if),
      .ctl                (ctl_if),
      .chan_status        (status_if),
      .ring_status        (ring_if),
      .if_rate            (if_rate),
      .late_count         (late_count),
      .refused_start_count(refused_start_count),
      .irq_late           (irq_late),
      .irq_restart        (irq_restart),
      .e5_active          (e5_active),
      .enable             (1'b1)
  );

  // test knobs
  int unsigned job_min = 8;
  int unsigned job_max = 60;
  int unsigned loop_min = 1;
  int unsigned loop_max = 40;
  int unsigned boundary_percent = 40;
  int unsigned null_update_percent = 20;
  int unsigned ring_period[N_STREAMS] = '{4, 2, 4, 4};
  bit ring_frozen = 1'b0;
  int unsigned action_gap = 200;
  int errors = 0;
  bit trace = 1'b0;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  // ring model
  logic [N_STREAMS-1:0][SCOUNT_W-1:0] written;
  logic [N_STREAMS-1:0][TICK_W-1:0] origin;
  logic [N_STREAMS-1:0] running;
  logic [N_BANDS-1:0] restart;
  e5_mode_t e5_mode;
  int unsigned ring_phase[N_STREAMS];

  assign ring_if.written = written;
  assign ring_if.origin  = origin;
  assign ring_if.running = running;
  assign ring_if.restart = restart;
  assign ring_if.e5_mode = e5_mode;

  always @(posedge clk) begin
    #1;
    if (!ring_frozen) begin
      for (int stream = 0; stream < N_STREAMS; stream++) begin
        ring_phase[stream]++;
        if (ring_phase[stream] >= ring_period[stream]) begin
          ring_phase[stream] = 0;
          written[stream] = written[stream] + 1;
        end
      end
    end
  end

  function automatic bit is_e5(input int ch);
    return ch >= L1_CHANNELS;
  endfunction

  function automatic stream_t lobe_stream(input int ch, input bit split, input bit sideband_sel,
                                          input e5_mode_t mode, input bit upper);
    if (!is_e5(ch)) return STREAM_L1;
    if (mode == E5_FULL_BAND) return STREAM_E5;
    if (split) return upper ? STREAM_E5U : STREAM_E5L;
    return sideband_sel ? STREAM_E5U : STREAM_E5L;
  endfunction

  function automatic longint unsigned margin_of(input stream_t stream);
    case (stream)
      STREAM_L1: return MarginL1;
      STREAM_E5: return MarginE5;
      default:   return MarginSideband;
    endcase
  endfunction

  // reference model of every channel
  bit                          m_active                 [Channels];
  bit                          m_start_pending          [Channels];
  bit                          m_init_sent              [Channels];
  bit              [GEN_W-1:0] m_gen                    [Channels];
  longint unsigned             m_next                   [Channels];
  bit                          m_first                  [Channels];
  int                          m_held                   [Channels];
  int                          m_owed                   [Channels];
  chan_cfg_t                   m_cfg                    [Channels];
  chan_cfg_t                   m_cfg_old                [Channels];
  longint unsigned             m_cfg_time               [Channels];
  bit                          m_cfg_valid              [Channels];
  bit                          m_split                  [Channels];
  bit                          m_sideband_sel           [Channels];
  nco_ctl_t                    m_ctl                    [Channels];
  bit                          m_ctl_valid              [Channels];
  dyn_state_t                  m_dyn                    [Channels];
  longint unsigned             m_stop_time              [Channels];
  bit              [GEN_W-1:0] m_stop_gen               [Channels];
  longint unsigned             m_stop_next              [Channels];
  start_t                      m_start                  [Channels];
  longint unsigned             m_jobs                   [Channels];
  int                          expected_late = 0;
  int                          seen_late = 0;
  longint unsigned             late_due                 [       $];
  int                          expected_restart_irq = 0;
  int                          seen_restart_irq = 0;
  int                          expected_refused = 0;
  longint unsigned             transfers = 0;
  longint unsigned             writebacks = 0;
  longint unsigned             updates = 0;

  // random payloads
  function automatic dyn_state_t random_dyn();
    logic [$bits(dyn_state_t)-1:0] bits;
    for (int word = 0; word * 32 < $bits(dyn_state_t); word++) begin
      bits[word*32+:32] = $urandom;
    end
    return dyn_state_t'(bits);
  endfunction

  function automatic nco_ctl_t random_ctl();
    logic [$bits(nco_ctl_t)-1:0] bits;
    for (int word = 0; word * 32 < $bits(nco_ctl_t); word++) begin
      bits[word*32+:32] = $urandom;
    end
    return nco_ctl_t'(bits);
  endfunction

  function automatic chan_cfg_t random_cfg(input int ch);
    logic [$bits(chan_cfg_t)-1:0] bits;
    chan_cfg_t cfg;
    for (int word = 0; word * 32 < $bits(chan_cfg_t); word++) begin
      bits[word*32+:32] = $urandom;
    end
    cfg = chan_cfg_t'(bits);
    if (!is_e5(ch)) begin
      cfg.lane.sideband_sel = 1'b0;
      cfg.lane.altboc = 1'b0;
    end
    return cfg;
  endfunction

  // lane models: one running and one queued job, writeback after a random delay
  typedef struct {
    job_t job;
    int unsigned length;
    int unsigned dump_at;
    bit boundary;
  } lane_job_t;

  typedef struct {
    logic [CH_W-1:0] ch;
    logic [GEN_W-1:0] gen;
    logic write;
    nco_ctl_t ctl;
    longint unsigned due;
  } answer_t;

  answer_t loop_queue[$];
  longint unsigned loop_last_due = 0;

  task automatic loop_push(input int ch, input logic [GEN_W-1:0] gen, input bit init_answer,
                           input logic signed [RATE_W-1:0] carr_rate,
                           input logic [RATE_W-1:0] code_rate);
    answer_t answer;
    longint unsigned due;
    answer.ch  = CH_W'(ch);
    answer.gen = gen;
    answer.ctl = random_ctl();
    if (init_answer) begin
      answer.write = 1'b1;
      answer.ctl.carr_rate = carr_rate;
      answer.ctl.code_rate = code_rate;
    end else begin
      answer.write = ($urandom % 100) >= null_update_percent;
    end
    due = cycle + loop_min + $urandom % (loop_max - loop_min + 1);
    if (due < loop_last_due) due = loop_last_due;
    loop_last_due = due;
    answer.due = due;
    loop_queue.push_back(answer);
  endtask

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lane_job_t queue[$];
    int unsigned elapsed;
    bit dumped;

    // ready changes only when a job is given or a writeback is taken
    always @(posedge clk) begin
      bit wb_next;
      if (!rst_n) begin
        queue.delete();
        wb_if[lane].valid  <= 1'b0;
        job_if[lane].ready <= 1'b0;
        elapsed = 0;
        dumped  = 0;
      end else begin
        wb_next = wb_if[lane].valid && !wb_if[lane].ready;
        if (wb_if[lane].valid && wb_if[lane].ready) take_writeback(wb_if[lane].wb);

        if (job_if[lane].valid && job_if[lane].ready) begin
          lane_job_t entry;
          check_job(lane, job_if[lane].job);
          entry.job = job_if[lane].job;
          entry.length = job_min + $urandom % (job_max - job_min + 1);
          entry.boundary = ($urandom % 100) < boundary_percent;
          // a dump at the very end makes its update meet the writeback
          entry.dump_at = ($urandom % 2) != 0 ? entry.length : $urandom % entry.length;
          queue.push_back(entry);
        end

        if (queue.size() > 0 && !wb_next) begin
          if (queue[0].boundary && !dumped && elapsed >= queue[0].dump_at) begin
            dumped = 1;
            m_owed[queue[0].job.ch]++;
            loop_push(queue[0].job.ch, queue[0].job.gen, 0, '0, '0);
          end
          if (elapsed >= queue[0].length) begin
            writeback_t wb;
            wb.ch       = queue[0].job.ch;
            wb.gen      = queue[0].job.gen;
            wb.chunk    = queue[0].job.chunk;
            wb.boundary = queue[0].boundary;
            wb.overrun  = 1'b0;
            wb.dyn      = random_dyn();
            wb_if[lane].wb <= wb;
            wb_next = 1'b1;
            void'(queue.pop_front());
            elapsed = 0;
            dumped  = 0;
          end else begin
            elapsed++;
          end
        end
        wb_if[lane].valid  <= wb_next;
        job_if[lane].ready <= queue.size() + int'(wb_next) < 2;
      end
    end

  end

  // loop model: answers in order, each after a random delay
  always @(posedge clk) begin
    if (!rst_n) begin
      update_if.valid <= 1'b0;
      init_if.ready   <= 1'b0;
    end else begin
      init_if.ready <= ($urandom % 4) != 0;
      if (update_if.valid && update_if.ready) begin
        void'(loop_queue.pop_front());
        update_if.valid <= 1'b0;
      end else if (!update_if.valid && loop_queue.size() > 0 && loop_queue[0].due <= cycle) begin
        nco_update_t update;
        update.ch    = loop_queue[0].ch;
        update.gen   = loop_queue[0].gen;
        update.write = loop_queue[0].write;
        update.ctl   = loop_queue[0].ctl;
        update_if.update <= update;
        update_if.valid  <= 1'b1;
      end
    end
  end

  // monitors: every transfer is checked against the reference model
  always @(posedge clk) begin
    if (rst_n) begin
      if (update_if.valid && update_if.ready) take_update(update_if.update);
      if (init_if.valid && init_if.ready) take_init();
      if (irq_late) begin
        seen_late++;
        if (late_due.size() == 0 || late_due[0] != cycle) begin
          fail("irq_late pulse not expected in this cycle");
        end
        if (late_due.size() > 0) void'(late_due.pop_front());
      end
      if (irq_restart) seen_restart_irq++;
    end
  end

  task automatic check_job(input int lane, input job_t job);
    int ch;
    stream_t lo;
    stream_t hi;
    bit current;
    ch = job.ch;
    transfers++;
    if (trace)
      $display("%0d: lane %0d job ch %0d gen %0d chunk %0d", cycle, lane, ch, job.gen, job.chunk);
    if (ch >= Channels) begin
      fail($sformatf("job for channel %0d outside the build", ch));
      return;
    end
    if (m_held[ch] != 0) fail($sformatf("channel %0d given to a second lane", ch));
    m_held[ch]++;

    // a job picked just before a stop is still given to a lane, with the old generation
    current = job.gen == m_gen[ch];
    if (!current) begin
      if (job.gen != m_stop_gen[ch] || cycle - m_stop_time[ch] > StopSlack ||
          job.chunk != CHUNK_W'(m_stop_next[ch])) begin
        fail($sformatf(
             "channel %0d job of generation %0d chunk %0d, channel at %0d",
             ch,
             job.gen,
             job.chunk,
             m_gen[ch]
             ));
      end
    end else if (!m_active[ch]) begin
      fail($sformatf("channel %0d dispatched while inactive", ch));
    end
    if (m_owed[ch] != 0) fail($sformatf("channel %0d dispatched with an update owed", ch));
    if (!current) return;

    if (job.chunk != CHUNK_W'(m_next[ch])) begin
      fail($sformatf("channel %0d chunk %0d, expected %0d", ch, job.chunk, m_next[ch]));
    end
    if (job.first != m_first[ch]) fail($sformatf("channel %0d first flag %0b", ch, job.first));
    m_next[ch]  = longint'(job.chunk) + 1;
    m_first[ch] = 1'b0;
    m_jobs[ch]++;

    if (job.band != (is_e5(ch) ? BAND_E5 : BAND_L1)) fail("job band");
    if (job.e5_mode != e5_mode) fail("job e5 mode");

    // configuration: the latest commit, or the one before if it came within the pick window
    if (m_cfg_valid[ch] && job.cfg != m_cfg[ch]) begin
      if (!(job.cfg == m_cfg_old[ch] && cycle - m_cfg_time[ch] <= CommitSlack)) begin
        fail($sformatf("channel %0d job carries a configuration never committed last", ch));
      end
    end
    if (m_ctl_valid[ch] && job.ctl != m_ctl[ch]) begin
      fail($sformatf("channel %0d loop word differs from the last update", ch));
    end
    if (job.dyn != m_dyn[ch]) fail($sformatf("channel %0d dynamic state differs", ch));

    lo = lobe_stream(ch, job.cfg.lane.split, job.cfg.lane.sideband_sel, e5_mode, 0);
    hi = lobe_stream(ch, job.cfg.lane.split, job.cfg.lane.sideband_sel, e5_mode, 1);
    if (job.if_rate_lo != if_rate[lo] || job.if_rate_hi != if_rate[hi]) fail("job IF rates");
    if (current && (written[lo] < (longint'(job.chunk) + 1) * CHUNK_SAMPLES ||
                    written[hi] < (longint'(job.chunk) + 1) * CHUNK_SAMPLES)) begin
      fail($sformatf("channel %0d chunk %0d dispatched before it was complete", ch, job.chunk));
    end
    if (written[lo] >= longint'(job.chunk) * CHUNK_SAMPLES + margin_of(
            lo
        ) || written[hi] >= longint'(job.chunk) * CHUNK_SAMPLES + margin_of(
            hi
        )) begin
      expected_late++;
      late_due.push_back(cycle + 2);
    end
  endtask

  task automatic take_writeback(input writeback_t wb);
    int ch;
    ch = wb.ch;
    writebacks++;
    if (m_held[ch] != 1) fail($sformatf("writeback of channel %0d not held", ch));
    m_held[ch] = 0;
    if (wb.gen == m_gen[ch]) m_dyn[ch] = wb.dyn;
  endtask

  task automatic take_update(input nco_update_t update);
    int ch;
    ch = update.ch;
    updates++;
    if (m_owed[ch] <= 0) fail($sformatf("update of channel %0d never owed", ch));
    m_owed[ch]--;
    if (update.gen == m_gen[ch]) begin
      if (update.write) begin
        m_ctl[ch] = update.ctl;
        m_ctl_valid[ch] = 1'b1;
      end
      if (m_start_pending[ch]) begin
        m_start_pending[ch] = 1'b0;
        m_active[ch] = 1'b1;
      end
    end
  endtask

  task automatic take_init();
    int ch;
    ch = init_if.ch;
    if (!m_start_pending[ch] && !m_init_sent[ch]) begin
      fail($sformatf("initialization of channel %0d without a start", ch));
    end
    if (m_held[ch] != 0) fail($sformatf("channel %0d initialized while a lane holds it", ch));
    if (m_owed[ch] != 0) fail($sformatf("channel %0d initialized with an update owed", ch));
    if (init_if.carr_rate != m_start[ch].carr_rate || init_if.code_rate != m_start[ch].code_rate)
      fail($sformatf("channel %0d initialization rates", ch));
    m_init_sent[ch] = 1'b0;
    m_owed[ch]++;
    loop_push(ch, init_if.gen, 1, init_if.carr_rate, init_if.code_rate);
  endtask

  // host model
  task automatic command(input ctl_op_t op, input int ch, input chan_cfg_t cfg, input start_t start,
                         output cfg_err_t err,
                         output logic [N_STREAMS-1:0][SCOUNT_W-1:0] written_at);
    ctl_if.req_valid <= 1'b1;
    ctl_if.req_op    <= op;
    ctl_if.req_ch    <= CH_W'(ch);
    ctl_if.req_cfg   <= cfg;
    ctl_if.req_start <= start;
    do @(posedge clk); while (!ctl_if.req_ready);
    written_at = written;
    ctl_if.req_valid <= 1'b0;
    do @(posedge clk); while (!ctl_if.resp_valid);
    err = ctl_if.resp_err;
    if (trace) begin
      $display("%0d: %s ch %0d chunk %0d -> %s (written %0d %0d %0d %0d)", cycle, op.name(), ch,
               start.chunk, err.name(), written[0], written[1], written[2], written[3]);
    end
  endtask

  task automatic read_status(input int ch, output logic [7:0] flags);
    status_if.req_valid <= 1'b1;
    status_if.req_ch    <= CH_W'(ch);
    @(posedge clk);
    status_if.req_valid <= 1'b0;
    @(posedge clk);
    if (!status_if.resp_valid) fail("status answer missing");
    flags = {
      status_if.gen,
      status_if.start_pending,
      status_if.commit_pending,
      status_if.update_pending,
      status_if.busy,
      status_if.active
    };
  endtask

  task automatic do_commit(input int ch, input chan_cfg_t cfg, input bit expect_busy);
    cfg_err_t err;
    logic [N_STREAMS-1:0][SCOUNT_W-1:0] seen;
    start_t none;
    none = '0;
    command(CTL_COMMIT, ch, cfg, none, err, seen);
    if (expect_busy) begin
      if (err != CFG_ERR_BUSY) fail($sformatf("commit of channel %0d answered %s", ch, err.name()));
      return;
    end
    if (err != CFG_OK) begin
      fail($sformatf("commit of channel %0d answered %s", ch, err.name()));
      return;
    end
    m_cfg_old[ch]      = m_cfg[ch];
    m_cfg[ch]          = cfg;
    m_cfg_time[ch]     = cycle;
    m_split[ch]        = cfg.lane.split;
    m_sideband_sel[ch] = cfg.lane.sideband_sel;
    if (!m_cfg_valid[ch]) m_cfg_old[ch] = cfg;
    m_cfg_valid[ch] = 1'b1;
  endtask

  // a commit is sent only while none is pending, as the host does
  task automatic commit_when_free(input int ch, input chan_cfg_t cfg);
    logic [7:0] flags;
    read_status(ch, flags);
    while (flags[3]) begin
      repeat (4) @(posedge clk);
      read_status(ch, flags);
    end
    do_commit(ch, cfg, 0);
  endtask

  function automatic cfg_err_t start_outcome(input int ch, input longint unsigned chunk,
                                             input logic [N_STREAMS-1:0][SCOUNT_W-1:0] seen,
                                             input bit restarted);
    stream_t streams[2];
    if (m_active[ch] || m_start_pending[ch]) return CFG_ERR_BUSY;
    streams[0] = lobe_stream(ch, m_split[ch], m_sideband_sel[ch], e5_mode, 0);
    streams[1] = lobe_stream(ch, m_split[ch], m_sideband_sel[ch], e5_mode, 1);
    if (restarted || !running[streams[0]] || !running[streams[1]]) return CFG_ERR_STREAM;
    foreach (streams[index]) begin
      longint unsigned count;
      longint signed   ahead;
      count = seen[streams[index]];
      ahead = longint'(chunk) - longint'(count / CHUNK_SAMPLES);
      if (!(count + CHUNK_SAMPLES < chunk * CHUNK_SAMPLES + margin_of(streams[index])))
        return CFG_ERR_START_WINDOW;
      if (ahead >= longint'(StartWindow)) return CFG_ERR_START_WINDOW;
    end
    return CFG_OK;
  endfunction

  longint unsigned restart_time[N_BANDS] = '{0, 0};

  task automatic do_start(input int ch, input longint unsigned chunk, output cfg_err_t err);
    start_t start;
    logic [N_STREAMS-1:0][SCOUNT_W-1:0] seen;
    longint unsigned taken;
    cfg_err_t expected;
    bit band;
    start.ch        = CH_W'(ch);
    start.chunk     = CHUNK_W'(chunk);
    start.carr_rate = $urandom;
    start.code_rate = $urandom;
    start.nco       = random_dyn().nco;
    start.lfsr      = random_dyn().lfsr;
    command(CTL_START, ch, '0, start, err, seen);
    taken = cycle;
    band = is_e5(ch);
    expected =
        start_outcome(ch, chunk, seen, restart_time[band] != 0 && restart_time[band] + 3 > taken);
    if (err != expected) begin
      fail($sformatf(
           "start of channel %0d at chunk %0d answered %s, expected %s (counts %0d %0d %0d %0d, split %0b sel %0b)",
           ch,
           chunk,
           err.name(),
           expected.name(),
           seen[0],
           seen[1],
           seen[2],
           seen[3],
           m_split[ch],
           m_sideband_sel[ch]
           ));
    end
    if (err != CFG_OK) begin
      expected_refused++;
      return;
    end
    m_gen[ch]++;
    m_start_pending[ch] = 1'b1;
    m_init_sent[ch]     = 1'b1;
    m_next[ch]          = chunk;
    m_first[ch]         = 1'b1;
    m_start[ch]         = start;
    m_dyn[ch].nco       = start.nco;
    m_dyn[ch].sums      = '0;
    m_dyn[ch].lfsr      = start.lfsr;
  endtask

  task automatic do_stop(input int ch);
    cfg_err_t err;
    logic [N_STREAMS-1:0][SCOUNT_W-1:0] seen;
    cfg_err_t expected;
    expected = m_start_pending[ch] ? CFG_ERR_BUSY : CFG_OK;
    command(CTL_STOP, ch, '0, '0, err, seen);
    if (err != expected) begin
      fail($sformatf("stop of channel %0d answered %s, expected %s", ch, err.name(), expected.name()
           ));
    end
    if (err == CFG_OK && m_active[ch]) begin
      m_active[ch]    = 1'b0;
      m_stop_gen[ch]  = m_gen[ch];
      m_stop_next[ch] = m_next[ch];
      m_gen[ch]++;
      m_stop_time[ch] = cycle;
    end
  endtask

  task automatic do_restart(input int band);
    int stopped;
    @(posedge clk);
    #1;
    stopped = 0;
    restart[band] = 1'b1;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      if ((stream == STREAM_L1) == (band == BAND_L1)) begin
        written[stream] = '0;
        origin[stream]  = cycle;
      end
    end
    for (int ch = 0; ch < Channels; ch++) begin
      if (is_e5(ch) == band && (m_active[ch] || m_start_pending[ch])) begin
        m_active[ch]        = 1'b0;
        m_start_pending[ch] = 1'b0;
        m_stop_gen[ch]      = m_gen[ch];
        m_stop_next[ch]     = m_next[ch];
        m_gen[ch]++;
        m_stop_time[ch] = cycle;
        stopped++;
      end
    end
    restart_time[band] = cycle;
    if (trace) $display("%0d: restart band %0d", cycle, band);
    if (stopped > 0) expected_restart_irq++;
    @(posedge clk);
    #1;
    restart[band] = 1'b0;
  endtask

  function automatic longint unsigned complete_chunks(input int ch);
    stream_t lo;
    stream_t hi;
    longint unsigned count;
    lo = lobe_stream(ch, m_split[ch], m_sideband_sel[ch], e5_mode, 0);
    hi = lobe_stream(ch, m_split[ch], m_sideband_sel[ch], e5_mode, 1);
    count = written[lo] < written[hi] ? written[lo] : written[hi];
    return count / CHUNK_SAMPLES;
  endfunction

  // a started channel is given a chunk at least one chunk ahead of its dispatch limit
  function automatic longint unsigned safe_chunk(input int ch);
    return complete_chunks(ch) + 1 + $urandom % 3;
  endfunction

  task automatic wait_active(input int ch);
    int guard;
    guard = 0;
    while (m_start_pending[ch] && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (m_start_pending[ch]) fail($sformatf("channel %0d never became active", ch));
  endtask

  task automatic wait_drained();
    int guard;
    bit pending;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
      pending = 0;
      for (int ch = 0; ch < Channels; ch++) begin
        if (m_held[ch] != 0 || m_owed[ch] != 0 || m_start_pending[ch]) pending = 1;
        if (m_active[ch] && m_next[ch] < complete_chunks(ch)) pending = 1;
      end
    end while (pending && guard < 200000);
    repeat (50) @(posedge clk);
    if (trace) begin
      for (int ch = 0; ch < Channels; ch++) begin
        $display("channel %0d active %0b next %0d complete %0d jobs %0d", ch, m_active[ch],
                 m_next[ch], complete_chunks(ch), m_jobs[ch]);
      end
    end
    for (int ch = 0; ch < Channels; ch++) begin
      if (m_held[ch] != 0) fail($sformatf("channel %0d still held", ch));
      if (m_owed[ch] != 0) fail($sformatf("channel %0d still owed an update", ch));
      if (m_active[ch] && m_next[ch] < complete_chunks(ch)) begin
        fail($sformatf(
             "channel %0d stopped at chunk %0d of %0d complete", ch, m_next[ch], complete_chunks(ch)
             ));
      end
    end
  endtask

  // tests
  task automatic reset_all();
    rst_n               = 1'b0;
    ctl_if.req_valid    = 1'b0;
    ctl_if.req_op       = CTL_COMMIT;
    ctl_if.req_ch       = '0;
    ctl_if.req_cfg      = '0;
    ctl_if.req_start    = '0;
    status_if.req_valid = 1'b0;
    status_if.req_ch    = '0;
    restart             = '0;
    running             = '1;
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      written[stream] = SCOUNT_W'($urandom % 4096);
      origin[stream] = {$urandom, $urandom};
      if_rate[stream] = {$urandom, $urandom};
      ring_phase[stream] = 0;
    end
    loop_queue.delete();
    late_due.delete();
    for (int ch = 0; ch < Channels; ch++) begin
      m_active[ch] = 0;
      m_start_pending[ch] = 0;
      m_init_sent[ch] = 0;
      m_gen[ch] = '0;
      m_next[ch] = 0;
      m_first[ch] = 0;
      m_held[ch] = 0;
      m_owed[ch] = 0;
      m_cfg_valid[ch] = 0;
      m_ctl_valid[ch] = 0;
      m_split[ch] = 0;
      m_sideband_sel[ch] = 0;
      m_stop_time[ch] = 0;
      m_jobs[ch] = 0;
    end
    repeat (8) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic start_all(input int behind = 0);
    cfg_err_t err;
    for (int ch = 0; ch < Channels; ch++) commit_when_free(ch, random_cfg(ch));
    for (int ch = 0; ch < Channels; ch++) begin
      longint unsigned chunk;
      chunk = safe_chunk(ch);
      chunk = chunk > longint'(behind) + 1 ? chunk - behind - 1 : 0;
      do_start(ch, chunk, err);
    end
  endtask

  task automatic test_random(input int unsigned actions, input int behind = 0);
    cfg_err_t err;
    start_all(behind);
    for (int unsigned action = 0; action < actions; action++) begin
      int ch;
      int choice;
      ch = $urandom % Channels;
      choice = $urandom % 100;
      repeat ($urandom % action_gap) @(posedge clk);
      if (choice < 55) begin
        commit_when_free(ch, random_cfg(ch));
      end else if (choice < 70) begin
        do_stop(ch);
      end else if (choice < 99) begin
        if (m_active[ch] && ($urandom % 4) != 0) do_stop(ch);
        do_start(ch, safe_chunk(ch), err);
      end else begin
        do_restart($urandom % 2);
      end
    end
    for (int ch = 0; ch < Channels; ch++) begin
      if (!m_active[ch] && !m_start_pending[ch]) do_start(ch, safe_chunk(ch), err);
    end
    ring_frozen = 1'b1;
    wait_drained();
    ring_frozen = 1'b0;
  endtask

  // start at both edges of the window and just outside them
  task automatic window_edges(input int ch);
    cfg_err_t err;
    stream_t lo;
    stream_t hi;
    longint unsigned count;
    longint unsigned low;
    longint unsigned high;
    longint unsigned margin;
    lo = lobe_stream(ch, m_split[ch], m_sideband_sel[ch], e5_mode, 0);
    hi = lobe_stream(ch, m_split[ch], m_sideband_sel[ch], e5_mode, 1);
    count = written[lo] > written[hi] ? written[lo] : written[hi];
    margin = margin_of(lo);
    // lowest chunk with count + 1024 < 1024k + margin
    low = (count + CHUNK_SAMPLES - margin) / CHUNK_SAMPLES + 1;
    count = written[lo] < written[hi] ? written[lo] : written[hi];
    high = count / CHUNK_SAMPLES + StartWindow - 1;
    if (start_outcome(
            ch, low - 1, written, 0
        ) != CFG_ERR_START_WINDOW || start_outcome(
            ch, low, written, 0
        ) != CFG_OK) begin
      fail("window edge arithmetic of the testbench");
    end
    do_start(ch, low - 1, err);
    do_start(ch, high + 1, err);
    do_start(ch, low, err);
    wait_active(ch);
    do_start(ch, low, err);
    do_stop(ch);
    do_start(ch, high, err);
    wait_active(ch);
    do_stop(ch);
  endtask

  task automatic test_window();
    start_all();
    for (int ch = 0; ch < Channels; ch++) begin
      cfg_err_t err;
      if (m_active[ch] || m_start_pending[ch]) begin
        wait_active(ch);
        do_stop(ch);
      end
    end
    ring_frozen = 1'b1;
    repeat (2000) @(posedge clk);
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      written[stream] = 20000 + SCOUNT_W'($urandom % 50000);
    end
    @(posedge clk);
    window_edges(0);
    window_edges(L1_CHANNELS - 1);
    window_edges(L1_CHANNELS);
    window_edges(Channels - 1);
    // exact lower edge: the count one below and at the limit
    for (int stream = 0; stream < N_STREAMS; stream++)
      written[stream] = 40 * 1024 + MarginL1 - 1025;
    @(posedge clk);
    window_edges(1 % L1_CHANNELS);
    for (int stream = 0; stream < N_STREAMS; stream++)
      written[stream] = 40 * 1024 + MarginL1 - 1024;
    @(posedge clk);
    window_edges(1 % L1_CHANNELS);
    ring_frozen = 1'b0;
    wait_drained();
  endtask

  // a commit while the channel's chunk is in a lane
  task automatic test_commit_inflight(input int rounds);
    int ch;
    int guard;
    logic [7:0] flags;
    chan_cfg_t cfg;
    cfg_err_t err;
    start_all();
    ch = L1_CHANNELS / 2;
    for (int round = 0; round < rounds; round++) begin
      job_min = 300;
      job_max = 400;
      guard   = 0;
      while (m_held[ch] == 0 && guard < 100000) begin
        @(posedge clk);
        guard++;
      end
      if (m_held[ch] == 0) fail("channel never dispatched");
      repeat (5) @(posedge clk);
      cfg = random_cfg(ch);
      cfg.lane.split = m_split[ch];
      cfg.lane.sideband_sel = m_sideband_sel[ch];
      do_commit(ch, cfg, 0);
      read_status(ch, flags);
      if (!flags[3] || !flags[1]) fail("commit of a held channel should be pending");
      do_commit(ch, random_cfg(ch), 1);
      job_min = 8;
      job_max = 60;
      guard   = 0;
      while (m_held[ch] != 0 && guard < 100000) begin
        @(posedge clk);
        guard++;
      end
      read_status(ch, flags);
      while (flags[1] || flags[3]) read_status(ch, flags);
      do_stop(ch);
      do_start(ch, safe_chunk(ch), err);
    end
    ring_frozen = 1'b1;
    wait_drained();
    ring_frozen = 1'b0;
  endtask

  // lanes freeing in consecutive cycles with one heavily loaded band
  task automatic test_burst();
    job_min  = 1;
    job_max  = 4;
    loop_min = 0;
    loop_max = 3;
    for (int stream = 0; stream < N_STREAMS; stream++) written[stream] += 8 * CHUNK_SAMPLES;
    test_random(100, 4);
  endtask

  initial begin
    string name;
    int unsigned actions;
    int unsigned watchdog;
    int unsigned rounds;
    if (!$value$plusargs("test=%s", name)) name = "random";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    if (!$value$plusargs("actions=%d", actions)) actions = 200;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2000000;
    if ($value$plusargs("ring_l1=%d", ring_period[STREAM_L1])) begin
      ring_period[STREAM_E5L] = ring_period[STREAM_L1];
      ring_period[STREAM_E5U] = ring_period[STREAM_L1];
    end
    void'($value$plusargs("ring_e5=%d", ring_period[STREAM_E5]));
    void'($value$plusargs("gap=%d", action_gap));
    void'($value$plusargs("job_max=%d", job_max));
    void'($value$plusargs("job_min=%d", job_min));
    e5_mode = $test$plusargs("sideband") ? E5_SIDEBAND : E5_FULL_BAND;
    fork
      begin
        repeat (watchdog) @(posedge clk);
        $fatal(1, "watchdog expired at cycle %0d", cycle);
      end
    join_none
    reset_all();
    case (name)
      "window": test_window();
      "commit": test_commit_inflight(rounds);
      "burst":  test_burst();
      default:  test_random(actions);
    endcase
    repeat (10) @(posedge clk);
    if (seen_late != expected_late)
      fail($sformatf("%0d late pulses, expected %0d", seen_late, expected_late));
    if (late_count != 32'(expected_late)) fail("late count");
    if (refused_start_count != 32'(expected_refused)) fail("refused start count");
    if (seen_restart_irq != expected_restart_irq) fail("restart interrupts");
    $display("transfers %0d writebacks %0d updates %0d late %0d refused %0d", transfers,
             writebacks, updates, expected_late, expected_refused);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
