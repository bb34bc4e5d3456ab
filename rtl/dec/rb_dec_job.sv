module rb_dec_job
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32,
    parameter int unsigned CHANNELS = L1_CHANNELS + E5_CHANNELS,
    parameter int unsigned STREAMS = CHANNELS + E5_CHANNELS
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           job_valid,
    output logic                                           job_ready,
    input  dec_job_t                                       job,
    input  logic                                           job_abort,
    output logic                                           job_copied,
    output logic                                           mem_rd_valid,
    input  logic                                           mem_rd_ready,
    output logic               [      DEC_WORD_ADDR_W-1:0] mem_rd_addr,
    input  logic                                           mem_rd_data_valid,
    input  logic               [           DEC_WORD_W-1:0] mem_rd_data,
    input  dec_format_t                                    formats                [DEC_FORMATS],
    input  dec_code_t                                      codes                  [  DEC_CODES],
    input  logic                                           vit_buf_rd_en,
    input  logic               [       DEC_BUF_ADDR_W-4:0] vit_buf_rd_addr,
    input  logic                                           vit_bit_valid,
    input  logic               [      DEC_PART_BITS_W-1:0] vit_bit_addr,
    input  logic                                           vit_bit_value,
    input  logic                                           ldpc_buf_rd_en,
    input  logic               [       DEC_BUF_ADDR_W-4:0] ldpc_buf_rd_addr,
    input  logic                                           ldpc_bit_valid,
    input  logic               [      DEC_PART_BITS_W-1:0] ldpc_bit_addr,
    input  logic                                           ldpc_bit_value,
    input  logic                                           gf_buf_rd_en,
    input  logic               [       DEC_BUF_ADDR_W-4:0] gf_buf_rd_addr,
    input  logic                                           gf_bit_valid,
    input  logic               [      DEC_PART_BITS_W-1:0] gf_bit_addr,
    input  logic                                           gf_bit_value,
    output logic               [                     31:0] buf_rd_data,
    output logic                                           vit_start_valid,
    input  logic                                           vit_start_ready,
    output logic                                           vit_start_continuous,
    output logic                                           vit_start_zero,
    output dec_code_ctrl_t                                 vit_start_code,
    output logic               [           VIT_STEP_W-1:0] vit_start_steps,
    output logic               [           VIT_STEP_W-1:0] vit_start_bits,
    output logic               [       DEC_BUF_ADDR_W-1:0] vit_start_base,
    output logic               [VIT_STATES*VIT_SAVE_W-1:0] vit_start_metrics,
    input  logic                                           vit_done_valid,
    input  logic               [           VIT_COST_W-1:0] vit_done_cost,
    input  logic               [VIT_STATES*VIT_SAVE_W-1:0] vit_done_metrics,
    output logic                                           ldpc_start_valid,
    input  logic                                           ldpc_start_ready,
    output dec_code_t                                      ldpc_start_code,
    output logic               [       DEC_BUF_ADDR_W-1:0] ldpc_start_base,
    input  logic                                           ldpc_done_valid,
    input  logic                                           ldpc_done_syndrome_zero,
    input  logic               [          LDPC_ITER_W-1:0] ldpc_done_iterations,
    output logic                                           gf_start_valid,
    input  logic                                           gf_start_ready,
    output dec_code_t                                      gf_start_code,
    output logic               [       DEC_BUF_ADDR_W-1:0] gf_start_base,
    input  logic                                           gf_done_valid,
    input  logic                                           gf_done_syndrome_zero,
    input  logic               [          LDPC_ITER_W-1:0] gf_done_iterations,
           rb_record_if.source                             record,
    output logic                                           ev_frame,
    output logic                                           ev_fail,
    output logic                                           ev_slip
);

  localparam int unsigned Parts = DEC_SECTIONS * 2;
  localparam int unsigned PartW = $clog2(Parts);
  localparam int unsigned BufWords = DEC_BUF_SYMBOLS / 8;

  typedef enum logic [1:0] {
    ENGINE_HARD    = 2'd0,
    ENGINE_VITERBI = 2'd1,
    ENGINE_LDPC    = 2'd2,
    ENGINE_GF64    = 2'd3
  } engine_t;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_COPY,
    JOB_SELECT,
    JOB_PART,
    JOB_START,
    JOB_RUN,
    JOB_RECORD
  } job_state_t;

  job_state_t state_q;
  job_state_t state_d;

  logic feed_idle;
  logic record_sent;
  logic last_part_q;

  // job in hand
  dec_job_t job_q;
  dec_format_t format;
  logic accept;

  assign job_ready = state_q == JOB_IDLE && feed_idle;
  assign accept = job_valid && job_ready;
  assign format = formats[job_q.format];

  always_ff @(posedge clk) begin
    if (accept) job_q <= job;
  end

  // copy into the job buffer
  logic feed_done;
  logic feed_we;
  logic [DEC_BUF_ADDR_W-4:0] feed_waddr;
  logic [31:0] feed_wdata;
  logic [Parts-1:0][DEC_BUF_ADDR_W-1:0] part_base;
  logic [(1<<PartW)-1:0][DEC_BUF_ADDR_W-1:0] part_base_padded;

  assign part_base_padded = $bits(part_base_padded)'(part_base);
  logic copy_abort;

  assign copy_abort = state_q == JOB_COPY && job_abort;
  assign job_copied = feed_done && state_q == JOB_COPY && !job_abort;

  rb_dec_feed u_feed (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (accept),
      .abort            (copy_abort),
      .format           (format),
      .region           (job_q.region),
      .first            (job_q.start),
      .inverted         (job_q.inverted),
      .idle             (feed_idle),
      .done             (feed_done),
      .mem_rd_valid     (mem_rd_valid),
      .mem_rd_ready     (mem_rd_ready),
      .mem_rd_addr      (mem_rd_addr),
      .mem_rd_data_valid(mem_rd_data_valid),
      .mem_rd_data      (mem_rd_data),
      .buf_we           (feed_we),
      .buf_waddr        (feed_waddr),
      .buf_wdata        (feed_wdata),
      .part_base        (part_base)
  );

  // part sequence
  logic [1:0] section_q;
  logic codeword_q;
  logic [PartW-1:0] part_q;
  // verilator lint_off UNUSEDSIGNAL
  // the code slots and the copy's fields
  dec_section_ctrl_t section_q_cfg;
  // verilator lint_on UNUSEDSIGNAL
  dec_code_t code_q;
  logic continuous_q;
  logic last_part;
  logic next_codeword;

  assign next_codeword = section_q_cfg.kind == SECTION_INTERLEAVER && section_q_cfg.two &&
      !codeword_q;
  assign last_part = continuous_q || !next_codeword && (section_q == format.ctrl.sections - 2'd1 ||
      section_q == 2'(DEC_SECTIONS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      section_q <= '0;
      codeword_q <= 1'b0;
      part_q <= '0;
    end else if (accept) begin
      section_q <= '0;
      codeword_q <= 1'b0;
      part_q <= '0;
    end else if (state_q == JOB_RECORD && record_sent && !last_part_q) begin
      part_q <= part_q + 1'b1;
      if (next_codeword) begin
        codeword_q <= 1'b1;
      end else begin
        codeword_q <= 1'b0;
        section_q  <= section_q + 2'd1;
      end
    end
  end

  dec_section_t [3:0] sections;
  dec_section_ctrl_t section_ctrl;

  assign sections = {$bits(dec_section_t)'(0), format.sections};
  assign section_ctrl = sections[section_q].ctrl;

  always_ff @(posedge clk) begin
    if (state_q == JOB_SELECT) begin
      section_q_cfg <= section_ctrl;
      code_q <= codes[codeword_q?section_ctrl.code1 : section_ctrl.code0];
      continuous_q <= format.ctrl.continuous;
    end
  end

  // part descriptor
  engine_t engine_q;
  logic [DEC_PART_BITS_W-1:0] bits_q;
  logic [VIT_STEP_W-1:0] steps_q;
  logic [DEC_BUF_ADDR_W-1:0] base_q;
  logic [DEC_PART_BITS_W-1:0] window_bits;
  logic [DEC_PART_BITS_W-1:0] ldpc_bits;
  logic [DEC_PART_BITS_W-1:0] gf_bits;

  assign window_bits = format.ctrl.frame_len[DEC_PART_BITS_W:1];
  assign ldpc_bits   = DEC_PART_BITS_W'(code_q.size.columns - LDPC_COL_W'(code_q.size.rows));
  assign gf_bits     = (ldpc_bits << 2) + (ldpc_bits << 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_q <= ENGINE_HARD;
      last_part_q <= 1'b0;
    end else if (state_q == JOB_PART) begin
      last_part_q <= last_part;
      if (continuous_q) engine_q <= ENGINE_VITERBI;
      else if (section_q_cfg.kind != SECTION_INTERLEAVER) engine_q <= ENGINE_HARD;
      else if (code_q.ctrl.code_type == CODE_CONV) engine_q <= ENGINE_VITERBI;
      else if (code_q.ctrl.code_type == CODE_LDPC) engine_q <= ENGINE_LDPC;
      else if (code_q.ctrl.code_type == CODE_GF64) engine_q <= ENGINE_GF64;
      else engine_q <= ENGINE_HARD;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == JOB_PART) begin
      base_q <= part_base_padded[part_q];
      if (continuous_q) begin
        bits_q  <= window_bits;
        steps_q <= VIT_STEP_W'(window_bits) + VIT_STEP_W'(VIT_DEPTH);
      end else if (section_q_cfg.kind != SECTION_INTERLEAVER) begin
        bits_q  <= DEC_PART_BITS_W'(section_q_cfg.length);
        steps_q <= '0;
      end else if (code_q.ctrl.code_type == CODE_CONV) begin
        bits_q  <= DEC_PART_BITS_W'(code_q.size.columns);
        steps_q <= VIT_STEP_W'(code_q.size.columns) + VIT_STEP_W'(VIT_TAIL);
      end else if (code_q.ctrl.code_type == CODE_LDPC) begin
        bits_q  <= ldpc_bits;
        steps_q <= '0;
      end else if (code_q.ctrl.code_type == CODE_GF64) begin
        bits_q  <= gf_bits;
        steps_q <= '0;
      end else begin
        bits_q  <= '0;
        steps_q <= '0;
      end
    end
  end

  // continuous window state
  logic window_phase;
  logic window_zero;
  logic window_slipped;
  logic window_finish;

  assign window_finish = state_q == JOB_RUN && continuous_q && vit_done_valid;

  rb_dec_window #(
      .STREAMS(STREAMS)
  ) u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (state_q == JOB_PART && continuous_q),
      .stream      (job_q.stream),
      .first       (job_q.first),
      .phase       (window_phase),
      .zero        (window_zero),
      .slipped     (window_slipped),
      .metrics     (vit_start_metrics),
      .finish      (window_finish),
      .cost        (vit_done_cost),
      .done_metrics(vit_done_metrics),
      .track       (format.ctrl.align == ALIGN_NONE),
      .slip_cost   (format.align.slip_cost),
      .slip_windows(format.align.slip_windows),
      .ev_slip     (ev_slip)
  );

  // engine starts
  assign vit_start_valid = state_q == JOB_START && engine_q == ENGINE_VITERBI;
  assign vit_start_continuous = continuous_q;
  assign vit_start_zero = window_zero;
  assign vit_start_code = code_q.ctrl;
  assign vit_start_steps = steps_q;
  assign vit_start_bits = VIT_STEP_W'(bits_q);
  assign vit_start_base = base_q + DEC_BUF_ADDR_W'(continuous_q && window_phase);

  assign ldpc_start_valid = state_q == JOB_START && engine_q == ENGINE_LDPC;
  assign ldpc_start_code = code_q;
  assign ldpc_start_base = base_q;

  assign gf_start_valid = state_q == JOB_START && engine_q == ENGINE_GF64;
  assign gf_start_code = code_q;
  assign gf_start_base = base_q;

  // hard decisions of an uncoded section
  logic hard_run_q;
  logic [DEC_PART_BITS_W-1:0] hard_count_q;
  logic [DEC_BUF_ADDR_W-1:0] hard_pos_q;
  logic hard_bit_valid_q;
  logic [DEC_PART_BITS_W-1:0] hard_bit_addr_q;
  logic [2:0] hard_lane_q;
  logic hard_last;
  logic hard_done_q;

  assign hard_last = hard_count_q == bits_q - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hard_run_q <= 1'b0;
      hard_bit_valid_q <= 1'b0;
      hard_done_q <= 1'b0;
    end else begin
      if (state_q == JOB_START && engine_q == ENGINE_HARD) hard_run_q <= bits_q != '0;
      else if (hard_run_q && hard_last) hard_run_q <= 1'b0;
      hard_bit_valid_q <= hard_run_q;
      hard_done_q <= state_q == JOB_START && engine_q == ENGINE_HARD && bits_q == '0 ||
          hard_run_q && hard_last;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == JOB_START) begin
      hard_count_q <= '0;
      hard_pos_q   <= base_q;
    end else if (hard_run_q) begin
      hard_count_q <= hard_count_q + 1'b1;
      hard_pos_q   <= hard_pos_q + 1'b1;
    end
    if (hard_run_q) begin
      hard_bit_addr_q <= hard_count_q;
      hard_lane_q <= hard_pos_q[2:0];
    end
  end

  // job buffer
  logic buf_en;
  logic buf_we;
  logic [DEC_BUF_ADDR_W-4:0] buf_addr;
  logic vit_running;
  logic ldpc_running;
  logic gf_running;

  assign vit_running  = state_q == JOB_RUN && engine_q == ENGINE_VITERBI;
  assign ldpc_running = state_q == JOB_RUN && engine_q == ENGINE_LDPC;
  assign gf_running   = state_q == JOB_RUN && engine_q == ENGINE_GF64;

  always_comb begin
    buf_en   = 1'b0;
    buf_we   = 1'b0;
    buf_addr = '0;
    if (feed_we) begin
      buf_en   = 1'b1;
      buf_we   = 1'b1;
      buf_addr = feed_waddr;
    end else if (hard_run_q) begin
      buf_en   = 1'b1;
      buf_addr = hard_pos_q[DEC_BUF_ADDR_W-1:3];
    end else if (vit_running) begin
      buf_en   = vit_buf_rd_en;
      buf_addr = vit_buf_rd_addr;
    end else if (ldpc_running) begin
      buf_en   = ldpc_buf_rd_en;
      buf_addr = ldpc_buf_rd_addr;
    end else if (gf_running) begin
      buf_en   = gf_buf_rd_en;
      buf_addr = gf_buf_rd_addr;
    end
  end

  rb_ram_sp #(
      .DEPTH(BufWords),
      .WIDTH(32)
  ) u_buffer (
      .clk  (clk),
      .en   (buf_en),
      .we   (buf_we),
      .addr (buf_addr),
      .wdata(feed_wdata),
      .rdata(buf_rd_data)
  );

  // decoded bits
  logic bit_valid;
  logic [DEC_PART_BITS_W-1:0] bit_addr;
  logic bit_value;

  always_comb begin
    bit_valid = 1'b0;
    bit_addr  = '0;
    bit_value = 1'b0;
    if (hard_bit_valid_q) begin
      bit_valid = 1'b1;
      bit_addr  = hard_bit_addr_q;
      bit_value = buf_rd_data[hard_lane_q*DEC_SOFT_W+DEC_SOFT_W-1];
    end else if (vit_running) begin
      bit_valid = vit_bit_valid;
      bit_addr  = vit_bit_addr;
      bit_value = vit_bit_value;
    end else if (ldpc_running) begin
      bit_valid = ldpc_bit_valid;
      bit_addr  = ldpc_bit_addr;
      bit_value = ldpc_bit_value;
    end else if (gf_running) begin
      bit_valid = gf_bit_valid;
      bit_addr  = gf_bit_addr;
      bit_value = gf_bit_value;
    end
  end

  // part status
  logic [VIT_COST_W-1:0] cost_q;
  logic syndrome_zero_q;
  logic [LDPC_ITER_W-1:0] iterations_q;
  logic engine_done;

  assign engine_done = vit_running && vit_done_valid || ldpc_running && ldpc_done_valid ||
      gf_running && gf_done_valid || state_q == JOB_RUN && engine_q == ENGINE_HARD && hard_done_q;

  always_ff @(posedge clk) begin
    if (state_q == JOB_PART) begin
      cost_q <= '0;
      syndrome_zero_q <= 1'b0;
      iterations_q <= '0;
    end else if (state_q == JOB_RUN && engine_q == ENGINE_VITERBI && vit_done_valid) begin
      cost_q <= vit_done_cost;
    end else if (state_q == JOB_RUN && engine_q == ENGINE_LDPC && ldpc_done_valid) begin
      syndrome_zero_q <= ldpc_done_syndrome_zero;
      iterations_q <= ldpc_done_iterations;
    end else if (gf_running && gf_done_valid) begin
      syndrome_zero_q <= gf_done_syndrome_zero;
      iterations_q <= gf_done_iterations;
    end
  end

  logic fail;

  assign fail = state_q == JOB_RUN && engine_q == ENGINE_LDPC && ldpc_done_valid &&
      !ldpc_done_syndrome_zero || gf_running && gf_done_valid && !gf_done_syndrome_zero;

  // record
  logic [7:0] flags;
  dec_rec_time_t time_fields;
  dec_rec_part_t part_fields;

  always_comb begin
    flags = '0;
    flags[0] = job_q.lobe;
    flags[1] = last_part_q;
    flags[2] = job_q.inverted;
    flags[3] = job_q.polarity;
    flags[4] = job_q.pattern_missed;
    flags[5] = continuous_q && window_phase;
    flags[6] = continuous_q && window_slipped;
    flags[7] = continuous_q;

    time_fields = '0;
    time_fields.frame = job_q.frame;
    time_fields.kind = engine_q;
    time_fields.part = DEC_PART_W'(part_q);
    time_fields.last_index = job_q.last_index;

    part_fields = '0;
    part_fields.bits = bits_q;
    part_fields.codeword = codeword_q;
    part_fields.format = job_q.format;
    part_fields.section = section_q;
    part_fields.syndrome_zero = syndrome_zero_q;
    part_fields.iterations = iterations_q;
    part_fields.cost = cost_q;
  end

  rb_dec_record #(
      .CHANNELS(CHANNELS)
  ) u_record (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (state_q == JOB_PART),
      .bit_valid  (bit_valid),
      .bit_addr   (bit_addr),
      .bit_value  (bit_value),
      .send       (engine_done),
      .ch         (job_q.ch),
      .gen        (job_q.gen),
      .flags      (flags),
      .time_fields(time_fields),
      .part_fields(part_fields),
      .sent       (record_sent),
      .record     (record)
  );

  // event pulses, a cycle late
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_frame <= 1'b0;
      ev_fail  <= 1'b0;
    end else begin
      ev_frame <= state_q == JOB_RECORD && record_sent && last_part_q;
      ev_fail  <= fail;
    end
  end

  // sequence
  always_comb begin
    state_d = state_q;
    case (state_q)
      JOB_IDLE:   if (accept) state_d = JOB_COPY;
      JOB_COPY: begin
        if (job_abort) state_d = JOB_IDLE;
        else if (feed_done) state_d = JOB_SELECT;
      end
      JOB_SELECT: state_d = JOB_PART;
      JOB_PART:   state_d = JOB_START;
      JOB_START: begin
        if (engine_q == ENGINE_HARD || engine_q == ENGINE_VITERBI && vit_start_ready ||
            engine_q == ENGINE_LDPC && ldpc_start_ready ||
            engine_q == ENGINE_GF64 && gf_start_ready) begin
          state_d = JOB_RUN;
        end
      end
      JOB_RUN:    if (engine_done) state_d = JOB_RECORD;
      JOB_RECORD: begin
        if (record_sent) state_d = last_part_q ? JOB_IDLE : JOB_SELECT;
      end
      default:    state_d = JOB_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) state_q <= JOB_IDLE;
    else state_q <= state_d;
  end

endmodule
