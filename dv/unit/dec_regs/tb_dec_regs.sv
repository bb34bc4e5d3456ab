module tb_dec_regs #(
    parameter int L1_CHANNELS = 48,
    parameter int E5_CHANNELS = 32,
    parameter int MEM_WORDS = 2048,
    parameter int JOBS = 128
);
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_dec_pkg::*;

  localparam int Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int Streams = Channels + E5_CHANNELS;
  localparam int CodeEntries = 8192;
  localparam int AnswerLimit = 200;

  // word addresses
  localparam int WordInfo = 'h000;
  localparam int WordError = 'h001;
  localparam int WordFrames = 'h002;
  localparam int FormatBase = 'h040;
  localparam int CodeBase = 'h0C0;
  localparam int StreamBase = 'h100;
  localparam int CodeMemBase = 'h8000;

  // refusal codes
  localparam int ErrRegion = 1;
  localparam int ErrFormat = 2;
  localparam int ErrPolarity = 3;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  rb_reg_if regs ();

  dec_stream_cfg_t                       stream_cfg             [    Streams];
  dec_region_t                           stream_region          [    Streams];
  dec_format_t                           formats                [DEC_FORMATS];
  dec_code_t                             codes                  [  DEC_CODES];
  logic                                  commit_valid;
  logic            [   DEC_STREAM_W-1:0] commit_stream;
  logic            [       Channels-1:0] chan_four_quad = '0;
  logic            [   DEC_STREAM_W-1:0] status_stream;
  logic            [     REG_DATA_W-1:0] status_word = '0;
  logic                                  code_req_valid;
  logic                                  code_req_ready = 1'b0;
  logic                                  code_req_write;
  logic            [DEC_CODE_ADDR_W-1:0] code_req_addr;
  logic            [               17:0] code_req_wdata;
  logic                                  code_resp_valid = 1'b0;
  logic            [               17:0] code_resp_rdata = '0;
  logic            [                5:0] events = '0;
  logic                                  irq_cfg_error;

  rb_dec_regs #(
      .L1_CHANNELS(L1_CHANNELS),
      .E5_CHANNELS(E5_CHANNELS),
      .MEM_WORDS  (MEM_WORDS),
      .JOBS       (JOBS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs),
      .stream_cfg     (stream_cfg),
      .stream_region  (stream_region),
      .formats        (formats),
      .codes          (codes),
      .commit_valid   (commit_valid),
      .commit_stream  (commit_stream),
      .chan_four_quad (chan_four_quad),
      .status_stream  (status_stream),
      .status_word    (status_word),
      .code_req_valid (code_req_valid),
      .code_req_ready (code_req_ready),
      .code_req_write (code_req_write),
      .code_req_addr  (code_req_addr),
      .code_req_wdata (code_req_wdata),
      .code_resp_valid(code_resp_valid),
      .code_resp_rdata(code_resp_rdata),
      .ev_frame       (events[0]),
      .ev_drop        (events[1]),
      .ev_flushed     (events[2]),
      .ev_lost        (events[3]),
      .ev_fail        (events[4]),
      .ev_slip        (events[5]),
      .irq_cfg_error  (irq_cfg_error)
  );

  // front status lookup, answered a cycle later
  function automatic logic [31:0] status_of(input int stream);
    return {16'(stream * 3 + 1), 8'h00, 4'(stream), 4'b0101};
  endfunction

  always @(posedge clk) status_word <= status_of(int'(status_stream));

  // code memory of the engine: grants when not busy, answers one to five cycles later
  logic [17:0] code_mem[CodeEntries];
  int grant_rate = 60;
  bit pending = 0;
  int pending_delay;
  logic pending_write;
  logic [DEC_CODE_ADDR_W-1:0] pending_addr;
  int code_accesses = 0;

  initial for (int e = 0; e < CodeEntries; e++) code_mem[e] = '0;

  always @(posedge clk) begin
    code_resp_valid <= 1'b0;
    if (!rst_n) begin
      pending = 0;
      code_req_ready <= 1'b0;
    end else begin
      if (pending) begin
        if (pending_delay == 0) begin
          code_resp_valid <= 1'b1;
          code_resp_rdata <= pending_write ? 18'($urandom) : code_mem[pending_addr];
          pending = 0;
        end else begin
          pending_delay--;
        end
      end
      if (code_req_valid && code_req_ready) begin
        if (pending) begin
          errors++;
          $error("code memory request granted while one is outstanding");
        end
        pending = 1;
        pending_delay = $urandom_range(4, 0);
        pending_write = code_req_write;
        pending_addr = code_req_addr;
        if (code_req_write) code_mem[code_req_addr] = code_req_wdata;
        code_accesses++;
      end
      code_req_ready <= !pending && $urandom_range(99, 0) < grant_rate;
    end
  end

  // answers
  int outstanding = 0;
  logic answer_err;
  logic [31:0] answer_data;
  bit answered;

  always @(posedge clk) begin
    if (rst_n && regs.req_valid && regs.req_ready) outstanding++;
    if (regs.resp_valid) begin
      if (outstanding == 0) begin
        errors++;
        $error("answer without a request at cycle %0d", cycle);
      end
      outstanding--;
      answered = 1;
      answer_err = regs.resp_err;
      answer_data = regs.resp_rdata;
    end
    if (!rst_n) outstanding = 0;
  end

  // commits and refusals seen
  int commits = 0;
  int last_commit = -1;
  int refusals = 0;

  always @(posedge clk) begin
    if (rst_n && commit_valid) begin
      commits++;
      last_commit = int'(commit_stream);
    end
    if (rst_n && irq_cfg_error) refusals++;
    if (rst_n && commit_valid && irq_cfg_error) begin
      errors++;
      $error("commit and refusal in one cycle");
    end
  end

  task automatic access (input bit write, input int addr, input logic [31:0] data,
                         input logic [3:0] strobe, output logic err, output logic [31:0] rdata);
    int waited;
    regs.req_valid <= 1'b1;
    regs.req_write <= write;
    regs.req_addr  <= 16'(addr);
    regs.req_wdata <= data;
    regs.req_wstrb <= strobe;
    @(posedge clk);
    while (!regs.req_ready) @(posedge clk);
    answered = 0;
    regs.req_valid <= 1'b0;
    regs.req_wdata <= 32'($urandom);
    regs.req_addr  <= 16'($urandom);
    waited = 0;
    @(posedge clk);
    while (!answered) begin
      waited++;
      if (waited > AnswerLimit) $fatal(1, "no answer to the access of word 0x%0h", addr);
      @(posedge clk);
    end
    err   = answer_err;
    rdata = answer_data;
  endtask

  task automatic write_word(input int addr, input logic [31:0] data,
                            input logic [3:0] strobe = 4'hF, input bit expect_err = 0);
    logic err;
    logic [31:0] rdata;
    access (1, addr, data, strobe, err, rdata);
    if (err !== expect_err) begin
      errors++;
      $error("write of word 0x%0h answered err %0b, expected %0b", addr, err, expect_err);
    end
  endtask

  task automatic check_word(input int addr, input logic [31:0] expected, input bit expect_err = 0);
    logic err;
    logic [31:0] rdata;
    access (0, addr, '0, 4'h0, err, rdata);
    if (err !== expect_err) begin
      errors++;
      $error("read of word 0x%0h answered err %0b, expected %0b", addr, err, expect_err);
    end else if (!expect_err && rdata !== expected) begin
      errors++;
      $error("read of word 0x%0h gave 0x%08h, expected 0x%08h", addr, rdata, expected);
    end
  endtask

  // format and code images built from the field tables
  typedef struct {
    int align;
    int continuous;
    int frame_len;
    int pattern_len;
    int sections;
    int miss_limit;
    int pattern;
    int sec_start;
    int slip_cost;
    int slip_windows;
    int kind[3];
    int by_columns[3];
    int two[3];
    int mask_split[3];
    int code0[3];
    int code1[3];
    int length[3];
    int rows[3];
    int columns[3];
    longint split[3];
  } format_spec_t;

  typedef struct {
    int code_type;
    int g0;
    int g1;
    int inv0;
    int inv1;
    int columns;
    int rows;
    int base;
    int iter_limit;
  } code_spec_t;

  function automatic format_spec_t format_default();
    format_spec_t spec;
    spec.align = 1;
    spec.continuous = 0;
    spec.frame_len = 300;
    spec.pattern_len = 8;
    spec.sections = 2;
    spec.miss_limit = 3;
    spec.pattern = 'h8B;
    spec.sec_start = 0;
    spec.slip_cost = 0;
    spec.slip_windows = 0;
    for (int j = 0; j < 3; j++) begin
      spec.kind[j] = 0;
      spec.by_columns[j] = 0;
      spec.two[j] = 0;
      spec.mask_split[j] = 0;
      spec.code0[j] = 0;
      spec.code1[j] = 0;
      spec.length[j] = 0;
      spec.rows[j] = 0;
      spec.columns[j] = 0;
      spec.split[j] = 0;
    end
    spec.kind[0] = 0;
    spec.length[0] = 8;
    spec.kind[1] = 1;
    spec.rows[1] = 8;
    spec.columns[1] = 32;
    spec.code0[1] = 1;
    return spec;
  endfunction

  function automatic logic [31:0] format_image(input format_spec_t spec, input int word);
    int j;
    if (word == 0) begin
      return (spec.align & 3) | (spec.continuous & 1) << 2 | (spec.frame_len & 'hFFF) << 4
          | (spec.pattern_len & 'h1F) << 16 | (spec.sections & 3) << 24 | (spec.miss_limit & 'hF) << 28;
    end
    if (word == 1) return spec.pattern & 'hFFFFFF;
    if (word == 2)
      return (spec.sec_start & 'h7FF) | (spec.slip_cost & 'hFFF) << 16 | (spec.slip_windows & 'hF) << 28;
    if (word == 3) return 0;
    j = word / 4 - 1;
    case (word % 4)
      0:
      return (spec.kind[j] & 3) | (spec.by_columns[j] & 1) << 2 | (spec.two[j] & 1) << 3
          | (spec.mask_split[j] & 1) << 4 | (spec.code0[j] & 7) << 5 | (spec.code1[j] & 7) << 8
          | (spec.length[j] & 'hFFF) << 12;
      1: return (spec.rows[j] & 'hFFF) | (spec.columns[j] & 'hFFF) << 16;
      2: return spec.split[j][31:0];
      default: return spec.split[j][63:32];
    endcase
  endfunction

  function automatic logic [31:0] code_image(input code_spec_t spec, input int word);
    case (word)
      0:
      return (spec.code_type & 3) | (spec.g0 & 'h7F) << 2 | (spec.g1 & 'h7F) << 9
          | (spec.inv0 & 1) << 16 | (spec.inv1 & 1) << 17;
      1: return (spec.columns & 'h7FF) | (spec.rows & 'h3FF) << 16;
      default: return (spec.base & 'h1FFF) | (spec.iter_limit & 'h1F) << 16;
    endcase
  endfunction

  task automatic load_format(input int index, input format_spec_t spec);
    for (int word = 0; word < 16; word++)
      write_word(FormatBase + 16 * index + word, format_image(spec, word));
  endtask

  task automatic load_code(input int index, input code_spec_t spec);
    for (int word = 0; word < 3; word++)
      write_word(CodeBase + 4 * index + word, code_image(spec, word));
  endtask

  function automatic code_spec_t conv_code(input int k);
    code_spec_t spec;
    spec = '{
        code_type: 1,
        g0: 'h79,
        g1: 'h5B,
        inv0: 0,
        inv1: 1,
        columns: k,
        rows: 0,
        base: 0,
        iter_limit: 0
    };
    return spec;
  endfunction

  function automatic code_spec_t ldpc_code(input int n, input int m, input int iter_limit);
    code_spec_t spec;
    spec = '{
        code_type: 2,
        g0: 0,
        g1: 0,
        inv0: 0,
        inv1: 0,
        columns: n,
        rows: m,
        base: 100,
        iter_limit: iter_limit
    };
    return spec;
  endfunction

  function automatic code_spec_t gf_code(input int n, input int m, input int iter_limit);
    code_spec_t spec;
    spec = ldpc_code(n, m, iter_limit);
    spec.code_type = 3;
    return spec;
  endfunction

  // stream words as the registers hold them
  int cfg_model[Streams];
  int region_model[Streams];

  function automatic int cfg_word(input int enable, input int format);
    return (enable & 1) | (format & 7) << 1;
  endfunction

  function automatic int region_word(input int base, input int size);
    return (base & 'h7FF) | (size & 'hFFF) << 16;
  endfunction

  function automatic int stream_channel(input int stream);
    return stream < Channels ? stream : stream - Channels + L1_CHANNELS;
  endfunction

  // a stream word write, with the outcome the commit rules give
  task automatic commit(input int stream, input bit region, input int value, input int expect_code,
                        input string label);
    int commits_before;
    int refusals_before;
    int error_before;
    logic err;
    logic [31:0] rdata;
    commits_before  = commits;
    refusals_before = refusals;
    access (0, WordError, '0, 4'h0, err, rdata);
    error_before = rdata;
    write_word(StreamBase + 4 * stream + (region ? 1 : 0), value);
    repeat (2) @(posedge clk);
    if (expect_code == 0) begin
      if (region) region_model[stream] = value;
      else cfg_model[stream] = value;
      if (commits != commits_before + 1 || last_commit != stream || refusals != refusals_before) begin
        errors++;
        $error("%s: stream %0d write not committed (commits %0d, refusals %0d)", label, stream,
               commits - commits_before, refusals - refusals_before);
      end
      check_word(WordError, error_before);
    end else begin
      if (commits != commits_before || refusals != refusals_before + 1) begin
        errors++;
        $error("%s: stream %0d write not refused (commits %0d, refusals %0d)", label, stream,
               commits - commits_before, refusals - refusals_before);
      end
      access (0, WordError, '0, 4'h0, err, rdata);
      if (rdata !== 32'(expect_code | stream << 8)) begin
        errors++;
        $error("%s: DEC_ERROR 0x%0h, expected code %0d for stream %0d", label, rdata, expect_code,
               stream);
      end
    end
    check_word(StreamBase + 4 * stream, cfg_model[stream]);
    check_word(StreamBase + 4 * stream + 1, region_model[stream]);
    if (int'(stream_cfg[stream]) != cfg_model[stream] || int'(stream_region[stream]) != region_model[stream]) begin
      errors++;
      $error("%s: stream %0d outputs differ from its words", label, stream);
    end
  endtask

  // a format or code change, then enabling stream s against it
  task automatic try_format(input int stream, input format_spec_t spec, input int expect_code,
                            input string label);
    load_format(7, spec);
    commit(stream, 0, cfg_word(0, 7), 0, {label, " (disable)"});
    commit(stream, 0, cfg_word(1, 7), expect_code, label);
  endtask

  task automatic try_code(input int stream, input code_spec_t code, input int expect_code,
                          input string label);
    format_spec_t spec;
    spec = format_default();
    spec.frame_len = 2048;
    spec.kind[1] = 1;
    spec.rows[1] = 1;
    spec.columns[1] = 1200;
    spec.code0[1] = 6;
    load_code(6, code);
    try_format(stream, spec, expect_code, label);
  endtask

  // registers and unmapped words
  task automatic run_registers();
    logic [31:0] data;
    format_spec_t spec;
    check_word(WordInfo, Streams | MEM_WORDS << 8 | (JOBS % 256) << 20);
    check_word(WordError, 0);
    for (int word = WordFrames; word < WordFrames + 6; word++) check_word(word, 0);

    // read-only words ignore writes
    write_word(WordInfo, 32'hFFFF_FFFF);
    write_word(WordError, 32'hFFFF_FFFF);
    write_word(WordFrames + 1, 32'h1234_5678);
    write_word(StreamBase + 2, 32'hFFFF_FFFF);
    check_word(WordInfo, Streams | MEM_WORDS << 8 | (JOBS % 256) << 20);
    check_word(WordError, 0);
    check_word(WordFrames + 1, 0);

    // every format word, with reserved bits read as zero
    for (int f = 0; f < DEC_FORMATS; f++) begin
      for (int word = 0; word < 16; word++) begin
        data = $urandom;
        write_word(FormatBase + 16 * f + word, data);
        check_word(FormatBase + 16 * f + word, data & format_writable(word));
      end
    end
    for (int d = 0; d < DEC_CODES; d++) begin
      for (int word = 0; word < 3; word++) begin
        data = $urandom;
        write_word(CodeBase + 4 * d + word, data);
        check_word(CodeBase + 4 * d + word, data & code_writable(word));
      end
    end

    // byte strobes
    write_word(FormatBase + 16 * 2 + 1, 32'h00AB_CDEF);
    write_word(FormatBase + 16 * 2 + 1, 32'h0012_3456, 4'b0010);
    check_word(FormatBase + 16 * 2 + 1, 32'h00AB_34EF);
    write_word(CodeBase + 4 * 5 + 2, 32'h001F_1FFF);
    write_word(CodeBase + 4 * 5 + 2, 32'h0000_0000, 4'b0100);
    check_word(CodeBase + 4 * 5 + 2, 32'h0000_1FFF);

    // format outputs follow the words
    spec = format_default();
    load_format(3, spec);
    if (formats[3].ctrl.frame_len != 300 || formats[3].ctrl.align != ALIGN_PATTERN
        || formats[3].pattern != 24'h8B || formats[3].sections[1].dims.columns != 32
        || formats[3].sections[1].ctrl.code0 != 1) begin
      errors++;
      $error("format 3 outputs do not match its words");
    end
    load_code(4, ldpc_code(600, 300, 9));
    if (codes[4].ctrl.code_type != CODE_LDPC || codes[4].size.columns != 600 || codes[4].size.rows != 300
        || codes[4].list.base != 100 || codes[4].list.iter_limit != 9) begin
      errors++;
      $error("code slot 4 outputs do not match its words");
    end

    // unmapped words
    check_word('h008, 0, 1);
    check_word('h03F, 0, 1);
    check_word('h0C3, 0, 1);
    check_word('h0DF, 0, 1);
    check_word('h0E0, 0, 1);
    check_word('h0FF, 0, 1);
    check_word(StreamBase + 3, 0, 1);
    check_word(StreamBase + 4 * Streams, 0, 1);
    check_word(StreamBase + 4 * Streams + 1, 0, 1);
    check_word('h2FF, 0, 1);
    check_word('h400, 0, 1);
    check_word('h7FFF, 0, 1);
    check_word(CodeMemBase + CodeEntries, 0, 1);
    check_word('hFFFF, 0, 1);
    write_word('h00F, 32'hFFFF_FFFF, 4'hF, 1);
    write_word(CodeBase + 4 * 2 + 3, 32'hFFFF_FFFF, 4'hF, 1);
    write_word(StreamBase + 4 * Streams, 32'hFFFF_FFFF, 4'hF, 1);
    write_word(CodeMemBase + CodeEntries + 5, 32'hFFFF_FFFF, 4'hF, 1);
    check_word(CodeBase + 4 * 2 + 3, 0, 1);
    if (commits != 0 || refusals != 0 || code_accesses != 0) begin
      errors++;
      $error("unmapped or read-only accesses committed a stream or reached the code memory");
    end

    // stream status from the front
    for (int s = 0; s < Streams; s += 5) check_word(StreamBase + 4 * s + 2, status_of(s));
    check_word(StreamBase + 4 * (Streams - 1) + 2, status_of(Streams - 1));
  endtask

  function automatic logic [31:0] format_writable(input int word);
    case (word)
      0: return 32'hF31F_FFF7;
      1: return 32'h00FF_FFFF;
      2: return 32'hFFFF_07FF;
      3: return 32'h0000_0000;
      default: begin
        case (word % 4)
          0: return 32'h00FF_F7FF;
          1: return 32'h0FFF_0FFF;
          default: return 32'hFFFF_FFFF;
        endcase
      end
    endcase
  endfunction

  function automatic logic [31:0] code_writable(input int word);
    case (word)
      0: return 32'h0003_FFFF;
      1: return 32'h03FF_07FF;
      default: return 32'h001F_1FFF;
    endcase
  endfunction

  // counters
  task automatic run_counters();
    int expected[6];
    for (int i = 0; i < 6; i++) expected[i] = 0;
    for (int n = 0; n < 500; n++) begin
      logic [5:0] pulse;
      pulse = 6'($urandom);
      events <= pulse;
      for (int i = 0; i < 6; i++) expected[i] += pulse[i];
      @(posedge clk);
    end
    events <= '0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < 6; i++) check_word(WordFrames + i, expected[i]);

    // counting goes on during an access
    fork
      begin
        for (int n = 0; n < 40; n++) begin
          events <= 6'b111111;
          @(posedge clk);
        end
        events <= '0;
      end
      begin
        for (int n = 0; n < 4; n++)
        check_word(WordInfo, Streams | MEM_WORDS << 8 | (JOBS % 256) << 20);
      end
    join
    repeat (3) @(posedge clk);
    for (int i = 0; i < 6; i++) check_word(WordFrames + i, expected[i] + 40);
  endtask

  // commit checks
  task automatic run_commits();
    format_spec_t spec;
    format_spec_t good;
    int stream;
    int last;
    int frame_room;

    load_code(1, conv_code(100));
    load_code(2, ldpc_code(1200, 432, 10));
    load_code(3, gf_code(200, 100, 5));
    load_code(4, gf_code(600, 300, 5));
    load_code(0,
              '{
                  code_type: 0,
                  g0: 0,
                  g1: 0,
                  inv0: 0,
                  inv1: 0,
                  columns: 100,
                  rows: 0,
                  base: 0,
                  iter_limit: 0
              });
    good = format_default();
    good.frame_len = 2048;
    load_format(7, good);
    stream = Streams - 1;
    last   = Streams - 1;

    // region while disabled, then enable
    commit(0, 1, region_word(0, 36), 0, "region of stream 0");
    commit(0, 0, cfg_word(1, 7), 0, "enable stream 0");
    commit(stream, 1, region_word(MEM_WORDS - 40, 40), 0, "region at the top");
    commit(stream, 0, cfg_word(1, 7), 0, "enable at the top");

    // region refusals
    commit(stream, 1, region_word(0, 0), ErrRegion, "size 0");
    commit(stream, 1, region_word(MEM_WORDS - 39, 40), ErrRegion, "region past the memory");
    commit(stream, 1, region_word(10, 34), ErrRegion, "region below a frame and margin");
    frame_room = (2048 + 192) / 64;
    commit(stream, 1, region_word(MEM_WORDS - frame_room, frame_room), 0,
           "region of exactly a frame");
    commit(stream, 1, region_word(MEM_WORDS - 40, 40), 0, "region back");

    // a disabled stream takes any words
    commit(1, 1, region_word(0, 0), 0, "disabled size 0");
    commit(1, 0, cfg_word(0, 7), 0, "disabled stream");
    commit(1, 1, region_word(MEM_WORDS - 1, 5), 0, "disabled region past the memory");
    commit(1, 0, cfg_word(1, 7), ErrRegion, "enable with a bad region");
    commit(1, 1, region_word(MEM_WORDS - 40, 40), 0, "disabled region fixed");

    // a refused region write leaves the enable, a refused enable leaves the region
    commit(stream, 0, cfg_word(0, 7), 0, "disable");
    commit(stream, 1, region_word(0, 0), 0, "disabled size 0 again");
    commit(stream, 0, cfg_word(1, 7), ErrRegion, "enable refused");
    commit(stream, 1, region_word(MEM_WORDS - 40, 40), 0, "region restored");

    // frame-level format refusals
    spec = good;
    spec.frame_len = 0;
    try_format(stream, spec, ErrFormat, "frame_len 0");
    spec = good;
    spec.frame_len = 2049;
    try_format(stream, spec, ErrFormat, "frame_len 2049");
    spec = good;
    spec.frame_len = 4095;
    try_format(stream, spec, ErrRegion, "frame_len 4095, which also outgrows the region");
    spec = good;
    spec.align = 3;
    try_format(stream, spec, ErrFormat, "align 3");

    // pattern length
    spec = good;
    spec.pattern_len = 0;
    try_format(stream, spec, ErrFormat, "pattern_len 0");
    spec = good;
    spec.pattern_len = 25;
    try_format(stream, spec, ErrFormat, "pattern_len 25");
    spec = good;
    spec.pattern_len = 24;
    try_format(stream, spec, 0, "pattern_len 24");
    spec = good;
    spec.frame_len = 20;
    spec.pattern_len = 21;
    spec.sections = 1;
    spec.length[0] = 8;
    try_format(stream, spec, ErrFormat, "pattern_len above frame_len");
    spec.pattern_len = 20;
    try_format(stream, spec, 0, "pattern_len equal to frame_len");
    spec = good;
    spec.align = 0;
    spec.pattern_len = 0;
    try_format(stream, spec, 0, "pattern_len 0 without a pattern");

    // sections
    spec = good;
    spec.sections = 0;
    try_format(stream, spec, ErrFormat, "sections 0");
    spec = good;
    spec.kind[1] = 2;
    try_format(stream, spec, ErrFormat, "continuous section in a block format");
    spec = good;
    spec.kind[0] = 3;
    try_format(stream, spec, ErrFormat, "section kind 3");
    spec = good;
    spec.kind[2] = 3;
    try_format(stream, spec, 0, "kind 3 after the last section");
    spec = good;
    spec.sections = 3;
    spec.kind[2] = 0;
    spec.length[2] = 768;
    try_format(stream, spec, 0, "three sections, uncoded 768");
    spec.length[2] = 769;
    try_format(stream, spec, ErrFormat, "uncoded 769");
    spec.length[2] = 0;
    try_format(stream, spec, ErrFormat, "uncoded 0");
    spec = good;
    spec.frame_len = 264;
    try_format(stream, spec, 0, "sections fill the frame");
    spec.frame_len = 263;
    try_format(stream, spec, ErrFormat, "sections one above the frame");
    spec = good;
    spec.sections = 3;
    spec.kind[0] = 1;
    spec.rows[0] = 32;
    spec.columns[0] = 32;
    spec.code0[0] = 1;
    spec.kind[1] = 1;
    spec.rows[1] = 16;
    spec.columns[1] = 64;
    spec.kind[2] = 0;
    spec.length[2] = 1;
    try_format(stream, spec, ErrFormat, "three sections one above 2048");
    spec.sections = 2;
    try_format(stream, spec, 0, "two sections of 2048");

    // interleaver dimensions
    spec = good;
    spec.rows[1] = 0;
    try_format(stream, spec, ErrFormat, "rows 0");
    spec = good;
    spec.columns[1] = 0;
    try_format(stream, spec, ErrFormat, "columns 0");
    spec = good;
    spec.sections = 1;
    spec.kind[0] = 1;
    spec.rows[0] = 64;
    spec.columns[0] = 32;
    spec.code0[0] = 1;
    try_format(stream, spec, 0, "interleaver of 2048");
    spec.columns[0] = 33;
    try_format(stream, spec, ErrFormat, "interleaver of 2112");
    spec.rows[0] = 4095;
    spec.columns[0] = 4095;
    try_format(stream, spec, ErrFormat, "interleaver of 4095 by 4095");
    spec = good;
    spec.rows[1] = 64;
    spec.columns[1] = 8;
    spec.mask_split[1] = 1;
    spec.two[1] = 1;
    spec.code1[1] = 2;
    try_format(stream, spec, 0, "mask split of 64 rows");
    spec.rows[1] = 65;
    try_format(stream, spec, ErrFormat, "mask split of 65 rows");
    spec.mask_split[1] = 0;
    try_format(stream, spec, 0, "65 rows without a mask split");

    // code slots named by codewords
    spec = good;
    spec.code0[1] = 0;
    try_format(stream, spec, ErrFormat, "code slot of type none");
    spec.code0[1] = 3;
    try_format(stream, spec, 0, "GF(64) code slot");
    spec.code0[1] = 4;
    try_format(stream, spec, ErrFormat, "GF(64) slot of binary sizes");
    spec.code0[1] = 2;
    try_format(stream, spec, 0, "binary LDPC slot");
    spec.two[1]   = 1;
    spec.code1[1] = 3;
    try_format(stream, spec, 0, "second codeword on a GF(64) slot");
    spec.code1[1] = 4;
    try_format(stream, spec, ErrFormat, "second codeword on a GF(64) slot of binary sizes");
    spec.code1[1] = 1;
    try_format(stream, spec, 0, "two codewords");
    spec.two[1]   = 0;
    spec.code1[1] = 3;
    try_format(stream, spec, 0, "code1 unused with one codeword");
    spec = good;
    spec.kind[0] = 0;
    spec.code0[0] = 3;
    try_format(stream, spec, 0, "code slot of an uncoded section unused");

    // convolutional k
    try_code(stream, conv_code(506), 0, "k 506");
    try_code(stream, conv_code(507), ErrFormat, "k 507");
    try_code(stream, conv_code(0), ErrFormat, "k 0");
    try_code(stream, conv_code(1), 0, "k 1");

    // binary LDPC sizes
    try_code(stream, ldpc_code(1200, 600, 1), 0, "LDPC 1200 by 600");
    try_code(stream, ldpc_code(1201, 600, 1), ErrFormat, "LDPC 1201 columns");
    try_code(stream, ldpc_code(0, 0, 1), ErrFormat, "LDPC 0 columns");
    try_code(stream, ldpc_code(800, 0, 1), ErrFormat, "LDPC 0 rows");
    try_code(stream, ldpc_code(1200, 601, 1), ErrFormat, "LDPC 601 rows");
    try_code(stream, ldpc_code(500, 500, 1), ErrFormat, "LDPC rows equal to columns");
    try_code(stream, ldpc_code(400, 401, 1), ErrFormat, "LDPC rows above columns");
    try_code(stream, ldpc_code(500, 499, 1), 0, "LDPC rows one below columns");
    try_code(stream, ldpc_code(1000, 232, 1), 0, "LDPC 768 information bits");
    try_code(stream, ldpc_code(1000, 231, 1), ErrFormat, "LDPC 769 information bits");
    try_code(stream, ldpc_code(1000, 500, 0), ErrFormat, "LDPC iter_limit 0");
    try_code(stream, ldpc_code(1000, 500, 31), 0, "LDPC iter_limit 31");

    // GF(64) LDPC sizes
    try_code(stream, gf_code(200, 100, 1), 0, "GF(64) 200 by 100");
    try_code(stream, gf_code(201, 100, 1), ErrFormat, "GF(64) 201 columns");
    try_code(stream, gf_code(0, 0, 1), ErrFormat, "GF(64) 0 columns");
    try_code(stream, gf_code(100, 0, 1), ErrFormat, "GF(64) 0 rows");
    try_code(stream, gf_code(200, 101, 1), ErrFormat, "GF(64) 101 rows");
    try_code(stream, gf_code(60, 60, 1), ErrFormat, "GF(64) rows equal to columns");
    try_code(stream, gf_code(40, 41, 1), ErrFormat, "GF(64) rows above columns");
    try_code(stream, gf_code(2, 1, 1), 0, "GF(64) 2 by 1");
    try_code(stream, gf_code(60, 59, 1), 0, "GF(64) rows one below columns");
    try_code(stream, gf_code(200, 72, 1), 0, "GF(64) 128 information symbols");
    try_code(stream, gf_code(200, 71, 1), ErrFormat, "GF(64) 129 information symbols");
    try_code(stream, gf_code(130, 1, 1), ErrFormat, "GF(64) 129 information symbols, one row");
    try_code(stream, gf_code(1200, 600, 1), ErrFormat, "GF(64) at the binary limits");
    try_code(stream, gf_code(1024 + 100, 50, 1), ErrFormat, "GF(64) 1124 columns");
    try_code(stream, gf_code(150, 50, 0), ErrFormat, "GF(64) iter_limit 0");
    try_code(stream, gf_code(150, 50, 31), 0, "GF(64) iter_limit 31");
    try_code(stream,
             '{
                 code_type: 0,
                 g0: 0,
                 g1: 0,
                 inv0: 0,
                 inv1: 0,
                 columns: 200,
                 rows: 100,
                 base: 0,
                 iter_limit: 5
             },
             ErrFormat, "type none with GF(64) sizes");

    // continuous formats
    spec = good;
    spec.continuous = 1;
    spec.align = 0;
    spec.frame_len = 896;
    spec.sections = 1;
    spec.kind[0] = 2;
    spec.code0[0] = 1;
    try_format(stream, spec, 0, "continuous W 448");
    spec.frame_len = 898;
    try_format(stream, spec, ErrFormat, "continuous W 449");
    spec.frame_len = 401;
    try_format(stream, spec, ErrFormat, "continuous frame_len odd");
    spec.frame_len = 400;
    spec.align = 1;
    try_format(stream, spec, ErrFormat, "continuous with a pattern");
    spec.align = 0;
    spec.sections = 2;
    try_format(stream, spec, ErrFormat, "continuous with two sections");
    spec.sections = 1;
    spec.kind[0]  = 0;
    try_format(stream, spec, ErrFormat, "continuous with an uncoded section");
    spec.kind[0]  = 2;
    spec.code0[0] = 2;
    try_format(stream, spec, ErrFormat, "continuous on an LDPC slot");
    spec.code0[0] = 0;
    try_format(stream, spec, ErrFormat, "continuous on an empty slot");
    spec.code0[0]  = 1;
    spec.kind[1]   = 3;
    spec.length[0] = 0;
    try_format(stream, spec, 0, "continuous ignores block section fields");

    // secondary alignment and the channel's PLL type
    spec = good;
    spec.align = 2;
    chan_four_quad = '0;
    try_format(stream, spec, ErrPolarity, "secondary alignment on a Costas channel");
    chan_four_quad[stream_channel(stream)] = 1'b1;
    try_format(stream, spec, 0, "secondary alignment on a four-quadrant channel");
    chan_four_quad = '1;
    chan_four_quad[stream_channel(stream)] = 1'b0;
    try_format(stream, spec, ErrPolarity, "other channels four-quadrant");
    chan_four_quad = '0;
    chan_four_quad[stream_channel(0)] = 1'b1;
    load_format(7, spec);
    commit(0, 0, cfg_word(1, 7), 0, "lobe 0 secondary");
    chan_four_quad = '0;
    chan_four_quad[stream_channel(Channels)] = 1'b1;
    commit(Channels, 1, region_word(100, 40), 0, "lobe 1 region");
    commit(Channels, 0, cfg_word(1, 7), 0, "lobe 1 of the first E5 channel");
    chan_four_quad = '0;
    chan_four_quad[L1_CHANNELS] = 1'b1;
    commit(Channels, 0, cfg_word(1, 7), 0, "lobe 1 on its channel");
    chan_four_quad[L1_CHANNELS] = 1'b0;
    commit(Channels, 0, cfg_word(1, 7), ErrPolarity, "lobe 1 of a Costas channel");

    // the first failing check in table order gives the code
    spec.frame_len = 0;
    load_format(7, spec);
    commit(Channels, 0, cfg_word(1, 7), ErrFormat, "format and polarity");
    commit(Channels, 1, region_word(0, 0), ErrRegion, "region, format and polarity");

    // partial strobe on the enable byte
    spec = good;
    load_format(7, spec);
    commit(last, 0, cfg_word(0, 7), 0, "disable last");
    write_word(StreamBase + 4 * last, 32'hFFFF_FF0F, 4'b0001);
    cfg_model[last] = cfg_word(1, 7);
    check_word(StreamBase + 4 * last, cfg_model[last]);
  endtask

  // code memory window
  task automatic run_code_memory();
    logic [17:0] model[int];
    int entry;
    logic [31:0] data;
    for (int n = 0; n < 200; n++) begin
      entry = (n < 4) ? (n == 0 ? 0 : n == 1 ? CodeEntries - 1 : n == 2 ? 1 : CodeEntries - 2)
          : $urandom_range(CodeEntries - 1, 0);
      data = $urandom;
      write_word(CodeMemBase + entry, data);
      model[entry] = data[17:0];
    end
    foreach (model[e]) check_word(CodeMemBase + e, 32'(model[e]));
    foreach (model[e]) begin
      if (code_mem[e] !== model[e]) begin
        errors++;
        $error("code memory entry %0d holds 0x%05h, expected 0x%05h", e, code_mem[e], model[e]);
      end
    end

    // byte strobes below the entry's three bytes read it first
    entry = 77;
    write_word(CodeMemBase + entry, 32'h0003_FFFF);
    write_word(CodeMemBase + entry, 32'h0000_1200, 4'b0010);
    check_word(CodeMemBase + entry, 32'h0003_12FF);
    write_word(CodeMemBase + entry, 32'hFFFC_0000, 4'b1100);
    check_word(CodeMemBase + entry, 32'h0000_12FF);
    write_word(CodeMemBase + entry, 32'h0001_0005, 4'b0111);
    check_word(CodeMemBase + entry, 32'h0001_0005);
    write_word(CodeMemBase + entry, 32'hFFFF_FFFF, 4'b0000);
    check_word(CodeMemBase + entry, 32'h0001_0005);

    // a slow engine
    grant_rate = 5;
    for (int n = 0; n < 20; n++) begin
      entry = $urandom_range(CodeEntries - 1, 0);
      data  = $urandom;
      write_word(CodeMemBase + entry, data);
      check_word(CodeMemBase + entry, 32'(data[17:0]));
    end
    grant_rate = 60;
  endtask

  // core reset in an access, then an access in the first cycle after it
  task automatic run_reset();
    format_spec_t spec;
    spec = format_default();
    load_format(2, spec);
    write_word(StreamBase + 1, region_word(0, 40));
    write_word(StreamBase, cfg_word(1, 2));
    grant_rate = 0;
    regs.req_valid <= 1'b1;
    regs.req_write <= 1'b0;
    regs.req_addr  <= 16'(CodeMemBase + 5);
    regs.req_wstrb <= '0;
    @(posedge clk);
    regs.req_valid <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b0;
    regs.req_valid <= 1'b1;
    regs.req_addr <= 16'(FormatBase + 32);
    repeat (3) @(posedge clk);
    if (regs.req_ready !== 1'b0 || regs.resp_valid !== 1'b0) begin
      errors++;
      $error("register bus active in reset");
    end
    grant_rate = 60;
    rst_n <= 1'b1;
    regs.req_valid <= 1'b0;
    check_word(FormatBase + 32, 0);
    check_word(StreamBase, 0);
    check_word(StreamBase + 1, 0);
    if (stream_cfg[0] != '0 || formats[2] != '0) begin
      errors++;
      $error("reset left settings behind");
    end
    check_word(CodeMemBase + 5, 32'(code_mem[5]));
    write_word(StreamBase, cfg_word(0, 1));
  endtask


  // random accesses against the decoder model
  task automatic run_random();
    string case_dir;
    string kind;
    int fd;
    int steps;
    int word;
    logic [31:0] data;
    int expect_err;
    int expect_commit;
    int commits_before;
    int refusals_before;
    logic err;
    logic [31:0] rdata;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    fd = $fopen({case_dir, "/accesses.txt"}, "r");
    if (fd == 0) $fatal(1, "no %s/accesses.txt", case_dir);
    steps = 0;
    while ($fscanf(
        fd, "%s %h %h %d %d", kind, word, data, expect_err, expect_commit
    ) == 5) begin
      steps++;
      if (kind == "Q") begin
        chan_four_quad[word] = data[0];
        continue;
      end
      commits_before  = commits;
      refusals_before = refusals;
      access (kind == "W", word, data, 4'hF, err, rdata);
      repeat (2) @(posedge clk);
      if (err !== 1'(expect_err)) begin
        errors++;
        $error("step %0d: %s of word 0x%0h answered err %0b, expected %0d", steps, kind, word, err,
               expect_err);
      end else if (kind == "R" && !err && rdata !== data) begin
        errors++;
        $error("step %0d: read of word 0x%0h gave 0x%08h, expected 0x%08h", steps, word, rdata,
               data);
      end
      if (expect_commit == 0 && (commits != commits_before + 1 || refusals != refusals_before)
          || expect_commit > 0 && (commits != commits_before || refusals != refusals_before + 1)
          || expect_commit < 0 && (commits != commits_before || refusals != refusals_before)) begin
        errors++;
        $error(
            "step %0d: write of word 0x%0h gave %0d commits and %0d refusals, expected outcome %0d",
            steps, word, commits - commits_before, refusals - refusals_before, expect_commit);
      end
    end
    $fclose(fd);
    if (steps == 0) $fatal(1, "no steps in %s/accesses.txt", case_dir);
    $display("random: %0d steps", steps);
  endtask

  string test;

  initial begin
    regs.req_valid = 1'b0;
    regs.req_write = 1'b0;
    regs.req_addr  = '0;
    regs.req_wdata = '0;
    regs.req_wstrb = '0;
    for (int s = 0; s < Streams; s++) begin
      cfg_model[s] = 0;
      region_model[s] = 0;
    end
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test)
      "registers": run_registers();
      "counters": run_counters();
      "commits": run_commits();
      "code_memory": run_code_memory();
      "reset": run_reset();
      "random": run_random();
      "all": begin
        run_registers();
        run_counters();
        run_commits();
        run_code_memory();
        run_reset();
      end
      default: $fatal(1, "unknown test %s", test);
    endcase
    repeat (10) @(posedge clk);
    if (outstanding != 0) begin
      errors++;
      $error("%0d accesses left unanswered", outstanding);
    end
    $display("%s: %0d commits, %0d refusals, %0d code memory accesses", test, commits, refusals,
             code_accesses);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
