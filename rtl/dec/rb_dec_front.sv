module rb_dec_front
  import rb_pkg::*;
  import rb_dec_pkg::*;
  import rb_dec_front_pkg::*;
#(
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32,
    parameter int unsigned MEM_WORDS = 2048,
    parameter int unsigned JOBS = 128,
    localparam int unsigned CHANNELS = L1_CHANNELS + E5_CHANNELS,
    localparam int unsigned STREAMS = CHANNELS + E5_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    rb_sym_if.sink symbols,

    input dec_stream_cfg_t                    stream_cfg   [    STREAMS],
    input dec_region_t                        stream_region[    STREAMS],
    input dec_format_t                        formats      [DEC_FORMATS],
    input logic                               commit_valid,
    input logic            [DEC_STREAM_W-1:0] commit_stream,

    input  logic [DEC_STREAM_W-1:0] status_stream,
    output logic [            31:0] status_word,

    output logic     job_valid,
    input  logic     job_ready,
    output dec_job_t job,
    output logic     job_abort,
    input  logic     job_copied,

    input  logic                       mem_rd_valid,
    output logic                       mem_rd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // a smaller build uses the low bits
    input  logic [DEC_WORD_ADDR_W-1:0] mem_rd_addr,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       mem_rd_data_valid,
    output logic [     DEC_WORD_W-1:0] mem_rd_data,

    output logic ev_drop,
    output logic ev_flushed,
    output logic ev_lost
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoSlotW = $clog2(FifoDepth);
  localparam int unsigned StateDepth = 1 << $clog2(STREAMS);
  localparam int unsigned StateAddrW = $clog2(StateDepth);
  localparam int unsigned StateW = FRONT_STATE_W;
  localparam int unsigned MemAddrW = $clog2(MEM_WORDS);
  localparam int unsigned SymW = DEC_SYM_ADDR_W;
  localparam int unsigned PosW = DEC_FRAME_W;
  localparam int unsigned LeadW = FRONT_LEAD_W;
  localparam int unsigned LeadMax = (1 << LeadW) - 1;
  localparam int unsigned WindowTail = 2 * VIT_DEPTH;
  localparam int unsigned FlushPorts = 3;
  localparam int unsigned StreamIndexW = $clog2(STREAMS);

  typedef struct packed {
    logic                         enable;
    logic [DEC_FORMAT_W-1:0]      format;
    logic [DEC_WORD_ADDR_W-1:0]   base;
    logic [DEC_REGION_SIZE_W-1:0] size;
  } settings_t;

  // link item or commit, in arrival order
  typedef struct packed {
    logic                    item_valid;
    logic                    flush;
    logic                    item_ok;
    logic                    pair_ok;
    logic [DEC_STREAM_W-1:0] stream;
    logic [DEC_STREAM_W-1:0] pair_stream;
    logic [GEN_W-1:0]        gen;
    logic                    polarity;
    logic [SEC_IDX_W-1:0]    sec_idx;
    logic [SCOUNT_W-1:0]     index;
    logic                    negative;
    logic [DEC_MEAN_W-1:0]   magnitude;
    logic                    commit_valid;
    logic [DEC_STREAM_W-1:0] commit_stream;
    settings_t               commit_settings;
  } link_op_t;

  // format fields and the constants derived from them
  typedef struct packed {
    dec_align_t                   align;
    logic continuous;
    logic [DEC_PATTERN_LEN_W-1:0] pattern_len;
    logic [DEC_MISS_W-1:0]        miss_limit;
    logic [DEC_PATTERN_MAX-1:0]   pattern;
    logic [DEC_PATTERN_MAX-1:0]   pattern_mask;
    logic [SEC_IDX_W-1:0]         sec_start;
    logic [PosW-1:0]              last_pos;
    logic [PosW-1:0]              check_pos;
    logic [PosW-1:0]              confirm_pos;
    logic [PosW-1:0]              back;
    logic                         pattern_is_frame;
  } format_info_t;

  // pipeline stage contents
  typedef struct packed {
    logic         valid;
    logic         item;
    logic         active;
    link_op_t     op;
    settings_t    settings;
    format_info_t info;
  } stage_t;

  typedef struct packed {
    logic                       first;
    logic [4:0]                 msb;
    logic                       below_msb;
    logic [DEC_MEAN_W+1:0]      triple;
    logic [DEC_MEAN_W:0]        diff;
    logic [DEC_PATTERN_MAX-1:0] hist;
    logic [SymW:0]              back_raw;
    logic [SymW-1:0]            region_last;
    logic [SymW-1:0]            abs_addr;
    logic                       lead_ok;
    logic                       sec_match;
    front_state_t               state;
    front_status_t              status;
  } calc_a_t;

  typedef struct packed {
    logic [DEC_SOFT_W-1:0]      soft_value;
    logic [DEC_MEAN_W-1:0]      mean;
    logic                       match_normal;
    logic                       match_inverted;
    logic                       at_last;
    logic                       at_check;
    logic                       at_confirm;
    logic                       at_tail;
    logic [SymW-1:0]            write_next;
    logic [SymW-1:0]            back;
    logic [DEC_PATTERN_MAX-1:0] hist;
    logic [SymW-1:0]            abs_addr;
    logic                       lead_ok;
    logic                       sec_match;
    front_state_t               state;
    front_status_t              status;
  } calc_b_t;

  // link FIFO
  link_op_t                                              fifo_q         [  FifoDepth];
  logic          [      FifoSlotW-1:0]                   fifo_rd_q;
  logic          [      FifoSlotW-1:0]                   fifo_wr_q;
  logic          [        FifoSlotW:0]                   fifo_count_q;
  logic          [      FifoDepth-1:0]                   fifo_flush_q;
  link_op_t                                              arrival;
  logic                                                  push;
  logic                                                  pop;
  link_op_t                                              head;
  logic                                                  head_item;

  // per-stream flops
  settings_t                                             settings_q     [    STREAMS];
  front_status_t                                         status_q       [    STREAMS];
  logic          [        STREAMS-1:0]                   fresh_q;
  format_info_t                                          info_q         [DEC_FORMATS];

  // stages
  stage_t                                                p1_q;
  stage_t                                                p2_q;
  stage_t                                                p3_q;
  calc_a_t                                               p2_calc_q;
  calc_b_t                                               p3_calc_q;
  calc_a_t                                               calc_a;
  calc_b_t                                               calc_b;

  logic                                                  commit_ahead;
  logic                                                  can_issue;
  logic          [         StateW-1:0]                   state_rdata;
  logic                                                  state_en;
  logic          [     StateAddrW-1:0]                   state_addr;
  front_state_t                                          state_wdata;
  logic                                                  p1_fresh;
  logic                                                  p1_fresh_q;
  front_state_t                                          ram_state;
  front_state_t                                          p1_state;
  front_status_t                                         p1_status;

  logic          [               31:0]                   status_next;

  // stage 3 decision
  front_state_t                                          next_state;
  front_status_t                                         next_status;
  logic                                                  make_job;
  logic                                                  lost;
  dec_job_t                                              new_job;
  logic          [           SymW-1:0]                   new_job_start;
  logic                                                  make_second;
  dec_job_t                                              second_job;
  logic          [           SymW-1:0]                   second_start;
  logic                                                  second_valid_q;
  logic                                                  second_stale_q;
  dec_job_t                                              second_job_q;
  logic          [           SymW-1:0]                   second_start_q;

  // stage 4 job
  logic                                                  p4_valid_q;
  logic                                                  p4_stale_q;
  dec_job_t                                              p4_job_q;
  logic          [           SymW-1:0]                   p4_start_q;
  logic          [DEC_WORD_ADDR_W-1:0]                   p4_base_q;
  dec_job_t                                              enq_job;

  // flushes applied in stage 3
  logic          [     FlushPorts-1:0]                   flush_valid;
  logic          [     FlushPorts-1:0][DEC_STREAM_W-1:0] flush_stream;

  // symbol memory
  logic                                                  mem_en;
  logic                                                  mem_we;
  logic          [       MemAddrW-1:0]                   mem_addr;
  logic          [     DEC_WORD_W-1:0]                   mem_wdata;
  logic          [     DEC_WORD_W-1:0]                   mem_rdata;
  logic                                                  grant;
  logic                                                  grant_q;

  // queue
  logic                                                  hold;
  logic                                                  queue_valid;
  dec_job_t                                              queue_job;
  logic                                                  ev_full;
  logic                                                  ev_overwrite;
  logic                                                  queue_flushed;
  logic                                                  queue_abort;

  function automatic logic [4:0] msb_index(input logic [DEC_MEAN_W-1:0] value);
    logic [4:0] index = '0;
    for (int bit_index = 1; bit_index < DEC_MEAN_W; bit_index++) begin
      if (value[bit_index]) index = 5'(bit_index);
    end
    return index;
  endfunction

  function automatic logic next_to_msb(input logic [DEC_MEAN_W-1:0] value);
    logic next = 1'b0;
    for (int bit_index = 1; bit_index < DEC_MEAN_W; bit_index++) begin
      if (value[bit_index]) next = value[bit_index-1];
    end
    return next;
  endfunction

  function automatic settings_t settings_of(input logic [DEC_STREAM_W-1:0] stream);
    return stream < DEC_STREAM_W'(STREAMS) ? settings_q[StreamIndexW'(stream)] : '0;
  endfunction

  function automatic front_status_t status_of(input logic [DEC_STREAM_W-1:0] stream);
    return stream < DEC_STREAM_W'(STREAMS) ? status_q[StreamIndexW'(stream)] : '0;
  endfunction

  // a link flush or commit of the stage names the stream
  function automatic logic flushes(input logic [DEC_STREAM_W-1:0] stream, input logic valid,
                                   input logic flush_item, input logic [DEC_STREAM_W-1:0] first,
                                   input logic pair_ok, input logic [DEC_STREAM_W-1:0] second,
                                   input logic commit, input logic [DEC_STREAM_W-1:0] committed);
    return valid && ((flush_item && (first == stream || (pair_ok && second == stream))) ||
                     (commit && committed == stream));
  endfunction

  // stream number and magnitude on arrival
  always_comb begin
    arrival = '0;
    arrival.item_valid = symbols.valid;
    arrival.flush = symbols.item.flush;
    arrival.gen = symbols.item.gen;
    arrival.polarity = symbols.item.polarity;
    arrival.sec_idx = symbols.item.sec_idx;
    arrival.index = symbols.item.index;
    arrival.negative = symbols.item.value < 0;
    arrival.magnitude = arrival.negative ? DEC_MEAN_W'(-symbols.item.value) :
        DEC_MEAN_W'(symbols.item.value);
    arrival.stream = DEC_STREAM_W'(symbols.item.ch);
    arrival.pair_stream = DEC_STREAM_W'(symbols.item.ch + CH_W'(CHANNELS - L1_CHANNELS));
    arrival.pair_ok = symbols.item.ch >= CH_W'(L1_CHANNELS) && symbols.item.ch < CH_W'(CHANNELS);
    if (symbols.item.lobe) begin
      arrival.stream  = arrival.pair_stream;
      arrival.item_ok = arrival.pair_ok;
    end else begin
      arrival.item_ok = symbols.item.ch < CH_W'(CHANNELS);
    end
    arrival.commit_valid  = commit_valid;
    arrival.commit_stream = commit_stream;
    if (commit_stream < DEC_STREAM_W'(STREAMS)) begin
      arrival.commit_settings.enable = stream_cfg[StreamIndexW'(commit_stream)].enable;
      arrival.commit_settings.format = stream_cfg[StreamIndexW'(commit_stream)].format;
      arrival.commit_settings.base   = stream_region[StreamIndexW'(commit_stream)].base;
      arrival.commit_settings.size   = stream_region[StreamIndexW'(commit_stream)].size;
    end
  end

  assign push = symbols.valid || commit_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_rd_q    <= '0;
      fifo_wr_q    <= '0;
      fifo_count_q <= '0;
      fifo_flush_q <= '0;
    end else begin
      if (push) begin
        fifo_wr_q <= fifo_wr_q + FifoSlotW'(1);
        fifo_flush_q[fifo_wr_q] <= arrival.commit_valid || (arrival.item_valid && arrival.flush);
      end
      if (pop) begin
        fifo_rd_q <= fifo_rd_q + FifoSlotW'(1);
        if (!(push && fifo_wr_q == fifo_rd_q)) fifo_flush_q[fifo_rd_q] <= 1'b0;
      end
      fifo_count_q <= fifo_count_q + (FifoSlotW + 1)'(push) - (FifoSlotW + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) fifo_q[fifo_wr_q] <= arrival;
  end

  assign head = fifo_q[fifo_rd_q];
  assign head_item = head.item_valid && !head.flush && head.item_ok;

  // issue at most one item in two cycles, none while an item of the same stream still has to
  // write its state back, and none behind a commit, which changes the settings the item reads
  assign commit_ahead = (p1_q.valid && p1_q.op.commit_valid) ||
      (p2_q.valid && p2_q.op.commit_valid) || (p3_q.valid && p3_q.op.commit_valid);
  assign can_issue = !head_item || (!p1_q.item && !p3_q.item && !commit_ahead &&
      !(p2_q.item && p2_q.op.stream == head.stream));
  assign pop = fifo_count_q != '0 && can_issue;

  // format constants
  always_ff @(posedge clk) begin
    for (int format = 0; format < DEC_FORMATS; format++) begin
      info_q[format].align <= formats[format].ctrl.align;
      info_q[format].continuous <= formats[format].ctrl.continuous;
      info_q[format].pattern_len <= formats[format].ctrl.pattern_len;
      info_q[format].miss_limit <= formats[format].ctrl.miss_limit;
      info_q[format].pattern <= formats[format].pattern;
      info_q[format].pattern_mask <= ~(DEC_PATTERN_MAX'('1) << formats[format].ctrl.pattern_len);
      info_q[format].sec_start <= formats[format].align.sec_start;
      info_q[format].last_pos <= formats[format].ctrl.frame_len - PosW'(1);
      info_q[format].check_pos <= PosW'(formats[format].ctrl.pattern_len) - PosW'(1);
      info_q[format].confirm_pos <= formats[format].ctrl.frame_len +
          PosW'(formats[format].ctrl.pattern_len) - PosW'(1);
      info_q[format].back <= formats[format].ctrl.continuous ?
          formats[format].ctrl.frame_len + PosW'(WindowTail) :
          PosW'(formats[format].ctrl.pattern_len) - PosW'(1);
      info_q[format].pattern_is_frame <=
          formats[format].ctrl.frame_len == PosW'(formats[format].ctrl.pattern_len);
    end
  end

  // stage 1, settings and the state read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_q.valid  <= 1'b0;
      p1_q.item   <= 1'b0;
      p1_q.active <= 1'b0;
    end else begin
      p1_q.valid  <= pop;
      p1_q.item   <= pop && head_item;
      p1_q.active <= pop && head_item && settings_of(head.stream).enable;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      p1_q.op <= head;
      p1_q.settings <= settings_of(head.stream);
      p1_q.info <= info_q[settings_of(head.stream).format];
    end
  end

  // the flushed bit is read at issue, together with the flushes in stages 1 to 3, which reach
  // the bits only at the end of stage 3
  always_ff @(posedge clk) begin
    if (pop) begin
      p1_fresh_q <= head.stream >= DEC_STREAM_W'(STREAMS) ||
          fresh_q[StreamIndexW'(head.stream)] || flushes(
          head.stream,
          p1_q.valid,
          p1_q.op.item_valid && p1_q.op.flush,
          p1_q.op.stream,
          p1_q.op.pair_ok,
          p1_q.op.pair_stream,
          p1_q.op.commit_valid,
          p1_q.op.commit_stream
      ) || flushes(
          head.stream,
          p2_q.valid,
          p2_q.op.item_valid && p2_q.op.flush,
          p2_q.op.stream,
          p2_q.op.pair_ok,
          p2_q.op.pair_stream,
          p2_q.op.commit_valid,
          p2_q.op.commit_stream
      ) || flushes(
          head.stream,
          p3_q.valid,
          p3_q.op.item_valid && p3_q.op.flush,
          p3_q.op.stream,
          p3_q.op.pair_ok,
          p3_q.op.pair_stream,
          p3_q.op.commit_valid,
          p3_q.op.commit_stream
      );
    end
  end

  assign p1_fresh  = p1_fresh_q;
  assign ram_state = front_state_t'(state_rdata);

  always_comb begin
    p1_state = p1_fresh ? '0 : ram_state;
    if (p1_fresh) begin
      p1_status = '0;
      p1_status.mode = p1_q.info.align == ALIGN_NONE ? MODE_ALIGNED : MODE_SEARCH;
    end else begin
      p1_status = status_of(p1_q.op.stream);
    end
  end

  always_comb begin
    logic [DEC_MEAN_W-1:0] used;
    logic [DEC_PATTERN_MAX-1:0] hist_older;

    calc_a = '0;
    calc_a.state = p1_state;
    calc_a.status = p1_status;
    calc_a.first = p1_state.lead == '0;
    used = calc_a.first ? p1_q.op.magnitude : p1_state.mean;
    calc_a.msb = msb_index(used);
    calc_a.below_msb = next_to_msb(used);
    calc_a.triple = (DEC_MEAN_W + 2)'({p1_q.op.magnitude, 1'b0}) +
        (DEC_MEAN_W + 2)'(p1_q.op.magnitude);
    // the difference is used only after the first symbol, so it skips the flush select
    calc_a.diff = $signed({1'b0, p1_q.op.magnitude}) - $signed({1'b0, ram_state.mean});

    // newest decision at bit pattern_len - 1
    hist_older = p1_state.hist >> 1;
    for (int bit_index = 0; bit_index < DEC_PATTERN_MAX; bit_index++) begin
      if (bit_index + 1 == int'(p1_q.info.pattern_len)) begin
        calc_a.hist[bit_index] = p1_q.op.negative;
      end else if (bit_index + 1 < int'(p1_q.info.pattern_len)) begin
        calc_a.hist[bit_index] = hist_older[bit_index];
      end
    end

    calc_a.back_raw = {1'b0, p1_state.write_addr} - (SymW + 1)'(p1_q.info.back);
    calc_a.region_last = {p1_q.settings.size[SymW-7:0] - (SymW - 6)'(1), 6'h3f};
    calc_a.abs_addr = {p1_q.settings.base[SymW-7:0], 6'h00} + p1_state.write_addr;
    calc_a.lead_ok = p1_state.lead >= LeadW'(p1_q.info.check_pos);
    calc_a.sec_match = p1_q.op.sec_idx == p1_q.info.sec_start;
  end

  // stage 2, scaling, matches and positions, and the symbol word read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_q.valid  <= 1'b0;
      p2_q.item   <= 1'b0;
      p2_q.active <= 1'b0;
    end else begin
      p2_q.valid  <= p1_q.valid;
      p2_q.item   <= p1_q.item;
      p2_q.active <= p1_q.active;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_q.valid) begin
      p2_q.op <= p1_q.op;
      p2_q.settings <= p1_q.settings;
      p2_q.info <= p1_q.info;
      p2_calc_q <= calc_a;
    end
  end

  always_comb begin
    logic [DEC_SCALED_W-1:0] weighted;
    logic [DEC_SCALED_W-1:0] halves;
    logic [DEC_SOFT_W-1:0] level;
    logic [PosW-1:0] pos;
    logic [SymW-1:0] write_addr;
    logic [SymW-1:0] wrapped;

    calc_b = '0;
    calc_b.state = p2_calc_q.state;
    calc_b.status = p2_calc_q.status;
    calc_b.hist = p2_calc_q.hist;
    calc_b.abs_addr = p2_calc_q.abs_addr;
    calc_b.lead_ok = p2_calc_q.lead_ok;
    calc_b.sec_match = p2_calc_q.sec_match;

    // soft value in half steps, rounded
    weighted = p2_calc_q.below_msb ? {p2_calc_q.triple, 1'b0} : {p2_q.op.magnitude, 3'b000};
    halves = weighted >> p2_calc_q.msb;
    if (halves >= DEC_SCALED_W'(2 * DEC_SOFT_MAX - 1)) level = DEC_SOFT_W'(DEC_SOFT_MAX);
    else if (halves < DEC_SCALED_W'(3)) level = DEC_SOFT_W'(1);
    else level = DEC_SOFT_W'((halves + DEC_SCALED_W'(1)) >> 1);
    calc_b.soft_value = p2_q.op.negative ? -level : level;

    // running mean
    calc_b.mean = p2_calc_q.first ? p2_q.op.magnitude :
        p2_calc_q.state.mean + DEC_MEAN_W'($signed(p2_calc_q.diff) >>> DEC_MEAN_SHIFT);

    calc_b.match_normal = p2_calc_q.hist == (p2_q.info.pattern & p2_q.info.pattern_mask);
    calc_b.match_inverted = p2_calc_q.hist == (~p2_q.info.pattern & p2_q.info.pattern_mask);

    pos = p2_calc_q.state.pos;
    calc_b.at_last = pos == p2_q.info.last_pos;
    calc_b.at_check = pos == p2_q.info.check_pos;
    calc_b.at_confirm = pos == p2_q.info.confirm_pos;
    calc_b.at_tail = pos == PosW'(WindowTail);

    write_addr = p2_calc_q.state.write_addr;
    calc_b.write_next = write_addr == p2_calc_q.region_last ? '0 : write_addr + SymW'(1);
    wrapped = p2_calc_q.back_raw[SymW-1:0] + SymW'({p2_q.settings.size, 6'h00});
    calc_b.back = p2_calc_q.back_raw[SymW] ? wrapped : p2_calc_q.back_raw[SymW-1:0];
  end

  // stage 3, alignment and the state and symbol writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3_q.valid  <= 1'b0;
      p3_q.item   <= 1'b0;
      p3_q.active <= 1'b0;
    end else begin
      p3_q.valid  <= p2_q.valid;
      p3_q.item   <= p2_q.item;
      p3_q.active <= p2_q.active;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_q.valid) begin
      p3_q.op <= p2_q.op;
      p3_q.settings <= p2_q.settings;
      p3_q.info <= p2_q.info;
      p3_calc_q <= calc_b;
    end
  end

  rb_dec_front_align u_align (
      .info_align      (p3_q.info.align),
      .info_continuous (p3_q.info.continuous),
      .info_pattern_len(p3_q.info.pattern_len),
      .info_miss_limit (p3_q.info.miss_limit),
      .pattern_is_frame(p3_q.info.pattern_is_frame),
      .polarity        (p3_q.op.polarity),
      .gen             (p3_q.op.gen),
      .index           (p3_q.op.index),
      .match_normal    (p3_calc_q.match_normal),
      .match_inverted  (p3_calc_q.match_inverted),
      .at_last         (p3_calc_q.at_last),
      .at_check        (p3_calc_q.at_check),
      .at_confirm      (p3_calc_q.at_confirm),
      .at_tail         (p3_calc_q.at_tail),
      .lead_ok         (p3_calc_q.lead_ok),
      .sec_match       (p3_calc_q.sec_match),
      .write_next      (p3_calc_q.write_next),
      .back            (p3_calc_q.back),
      .state           (p3_calc_q.state),
      .status          (p3_calc_q.status),
      .next_state      (next_state),
      .next_status     (next_status),
      .make_job        (make_job),
      .lost            (lost),
      .job             (new_job),
      .job_start       (new_job_start),
      .make_second     (make_second),
      .second          (second_job),
      .second_start    (second_start)
  );

  // the link's items of one stream never meet in stages 1 to 3, so the state is read
  // from the RAM without a bypass
  always_comb begin
    state_wdata = next_state;
    state_wdata.mean = p3_calc_q.mean;
    state_wdata.hist = p3_calc_q.hist;
    state_wdata.write_addr = p3_calc_q.write_next;
    state_wdata.lead = p3_calc_q.state.lead == LeadW'(LeadMax) ? LeadW'(LeadMax) :
        p3_calc_q.state.lead + LeadW'(1);
  end

  assign state_en   = (pop && head_item) || p3_q.active;
  assign state_addr = p3_q.active ? StateAddrW'(p3_q.op.stream) : StateAddrW'(head.stream);

  rb_ram_sp #(
      .DEPTH(StateDepth),
      .WIDTH(StateW)
  ) u_state (
      .clk  (clk),
      .en   (state_en),
      .we   (p3_q.active),
      .addr (state_addr),
      .wdata(state_wdata),
      .rdata(state_rdata)
  );

  // flushes of stage 3: both streams of a link flush, then the commit
  always_comb begin
    flush_valid[0]  = p3_q.valid && p3_q.op.item_valid && p3_q.op.flush && p3_q.op.item_ok;
    flush_stream[0] = p3_q.op.stream;
    flush_valid[1]  = p3_q.valid && p3_q.op.item_valid && p3_q.op.flush && p3_q.op.pair_ok;
    flush_stream[1] = p3_q.op.pair_stream;
    flush_valid[2]  = p3_q.valid && p3_q.op.commit_valid;
    flush_stream[2] = p3_q.op.commit_stream;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= '1;
      for (int stream = 0; stream < STREAMS; stream++) begin
        settings_q[stream] <= '0;
        status_q[stream]   <= '0;
      end
    end else begin
      if (p3_q.active) begin
        fresh_q[StreamIndexW'(p3_q.op.stream)]  <= 1'b0;
        status_q[StreamIndexW'(p3_q.op.stream)] <= next_status;
      end
      for (int port = 0; port < FlushPorts; port++) begin
        if (flush_valid[port]) fresh_q[StreamIndexW'(flush_stream[port])] <= 1'b1;
      end
      if (p3_q.valid && p3_q.op.commit_valid) begin
        settings_q[StreamIndexW'(p3_q.op.commit_stream)] <= p3_q.op.commit_settings;
      end
    end
  end

  // a symbol word is read in stage 2 and written back in stage 3, and the
  // job unit's reads take the other cycles
  assign grant = mem_rd_valid && mem_rd_ready;
  assign mem_rd_ready = rst_n && !p2_q.active && !p3_q.active;
  assign mem_en = p2_q.active || p3_q.active || mem_rd_valid;
  assign mem_we = p3_q.active;

  always_comb begin
    if (p3_q.active) mem_addr = MemAddrW'(p3_calc_q.abs_addr[SymW-1:6]);
    else if (p2_q.active) mem_addr = MemAddrW'(p2_calc_q.abs_addr[SymW-1:6]);
    else mem_addr = MemAddrW'(mem_rd_addr);
  end

  always_comb begin
    mem_wdata = mem_rdata;
    mem_wdata[p3_calc_q.abs_addr[5:0]*DEC_SOFT_W+:DEC_SOFT_W] = p3_calc_q.soft_value;
  end

  rb_ram_sp #(
      .DEPTH(MEM_WORDS),
      .WIDTH(DEC_WORD_W)
  ) u_symbols (
      .clk  (clk),
      .en   (mem_en),
      .we   (mem_we),
      .addr (mem_addr),
      .wdata(mem_wdata),
      .rdata(mem_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q           <= 1'b0;
      mem_rd_data_valid <= 1'b0;
    end else begin
      grant_q           <= grant;
      mem_rd_data_valid <= grant_q;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_q) mem_rd_data <= mem_rdata;
  end

  // stage 4, the job enters the queue, and a second job of the same symbol follows a cycle
  // later, before the next item can reach stage 4
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p4_valid_q     <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      p4_valid_q     <= (p3_q.active && make_job) || second_valid_q;
      second_valid_q <= p3_q.active && make_second;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_q.active && make_job) begin
      p4_job_q <= new_job;
      p4_job_q.stream <= p3_q.op.stream;
      p4_start_q <= new_job_start;
      p4_base_q <= p3_q.settings.base;
      p4_stale_q <= p3_q.op.commit_valid && p3_q.op.commit_stream == p3_q.op.stream;
    end else if (second_valid_q) begin
      p4_job_q   <= second_job_q;
      p4_start_q <= second_start_q;
      p4_stale_q <= second_stale_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_q.active && make_second) begin
      second_job_q <= second_job;
      second_job_q.stream <= p3_q.op.stream;
      second_start_q <= second_start;
      second_stale_q <= p3_q.op.commit_valid && p3_q.op.commit_stream == p3_q.op.stream;
    end
  end

  always_comb begin
    enq_job = p4_job_q;
    enq_job.start = {p4_base_q[SymW-7:0], 6'h00} + p4_start_q;
  end

  // flushes waiting in the FIFO or the stages hold the head, since they mark jobs stale
  // only when they reach stage 3
  assign hold = (|fifo_flush_q) || commit_valid || (symbols.valid && symbols.item.flush) ||
      (p1_q.valid && (p1_q.op.commit_valid || (p1_q.op.item_valid && p1_q.op.flush))) ||
      (p2_q.valid && (p2_q.op.commit_valid || (p2_q.op.item_valid && p2_q.op.flush))) ||
      (p3_q.valid && (p3_q.op.commit_valid || (p3_q.op.item_valid && p3_q.op.flush)));

  rb_dec_queue #(
      .JOBS       (JOBS),
      .FLUSH_PORTS(FlushPorts)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .enq_valid   (p4_valid_q),
      .enq_job     (enq_job),
      .enq_stale   (p4_stale_q),
      .flush_valid (flush_valid),
      .flush_stream(flush_stream),
      .write_valid (p3_q.active),
      .write_stream(p3_q.op.stream),
      .write_addr  (p3_calc_q.abs_addr),
      .hold        (hold),
      .job_valid   (queue_valid),
      .job_ready   (job_ready),
      .job         (queue_job),
      .job_abort   (queue_abort),
      .job_copied  (job_copied),
      .ev_full     (ev_full),
      .ev_overwrite(ev_overwrite),
      .ev_flushed  (queue_flushed)
  );

  // the job's settings are the stream's own, since any change since the job was made
  // flushed the stream and made the job stale
  always_comb begin
    job = queue_job;
    if (queue_job.stream >= DEC_STREAM_W'(CHANNELS)) begin
      job.ch   = CH_W'(queue_job.stream - DEC_STREAM_W'(CHANNELS - L1_CHANNELS));
      job.lobe = 1'b1;
    end else begin
      job.ch   = CH_W'(queue_job.stream);
      job.lobe = 1'b0;
    end
    job.format = settings_of(queue_job.stream).format;
    job.region = '0;
    job.region.base = settings_of(queue_job.stream).base;
    job.region.size = settings_of(queue_job.stream).size;
  end

  // nothing is offered or granted while the unit is in reset, whatever its flops hold
  assign job_valid = queue_valid && rst_n;
  assign job_abort = queue_abort && rst_n;

  // events leave registered, since the overwrite compare spans every job slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_drop    <= 1'b0;
      ev_flushed <= 1'b0;
      ev_lost    <= 1'b0;
    end else begin
      ev_drop    <= ev_full || ev_overwrite;
      ev_flushed <= queue_flushed;
      ev_lost    <= p3_q.active && lost;
    end
  end

  // status lookup, where a flushed stream shows its state after reset, in which an enabled
  // stream without alignment is aligned
  always_comb begin
    front_status_t looked_up;
    logic enable;
    logic [DEC_FORMAT_W-1:0] format;
    looked_up = status_of(status_stream);
    enable = settings_of(status_stream).enable;
    format = settings_of(status_stream).format;
    status_next = '0;
    if (status_stream < DEC_STREAM_W'(STREAMS) && fresh_q[StreamIndexW'(status_stream)]) begin
      status_next[0] = enable && info_q[format].align == ALIGN_NONE;
    end else begin
      status_next[0] = looked_up.mode == MODE_ALIGNED;
      status_next[1] = looked_up.inverted;
      status_next[2] = looked_up.mode == MODE_CONFIRM;
      status_next[7:4] = looked_up.miss;
      status_next[31:16] = looked_up.frame;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) status_word <= '0;
    else status_word <= status_next;
  end

endmodule
