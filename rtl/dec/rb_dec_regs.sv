module rb_dec_regs
  import rb_pkg::*;
  import rb_dec_pkg::*;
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

    rb_reg_if.unit regs,

    output dec_stream_cfg_t                           stream_cfg     [    STREAMS],
    output dec_region_t                               stream_region  [    STREAMS],
    output dec_format_t                               formats        [DEC_FORMATS],
    output dec_code_t                                 codes          [  DEC_CODES],
    output logic                                      commit_valid,
    output logic            [       DEC_STREAM_W-1:0] commit_stream,
    input  logic            [           CHANNELS-1:0] chan_four_quad,
    output logic            [       DEC_STREAM_W-1:0] status_stream,
    input  logic            [         REG_DATA_W-1:0] status_word,
    output logic                                      code_req_valid,
    input  logic                                      code_req_ready,
    output logic                                      code_req_write,
    output logic            [    DEC_CODE_ADDR_W-1:0] code_req_addr,
    output logic            [LDPC_COL_W+DEC_COEF_W:0] code_req_wdata,
    input  logic                                      code_resp_valid,
    input  logic            [LDPC_COL_W+DEC_COEF_W:0] code_resp_rdata,
    input  logic                                      ev_drop,
    input  logic                                      ev_flushed,
    input  logic                                      ev_lost,
    input  logic                                      ev_frame,
    input  logic                                      ev_fail,
    input  logic                                      ev_slip,
    output logic                                      irq_cfg_error
);

  localparam int unsigned DataW = REG_DATA_W;
  localparam int unsigned Bytes = REG_STRB_W;
  localparam int unsigned CounterW = 32;
  localparam int unsigned Counters = 6;
  localparam int unsigned FormatWordW = $clog2(DEC_FORMAT_WORDS);
  localparam int unsigned CodeWordW = $clog2(DEC_CODE_WORDS);
  localparam int unsigned StreamWords = 4;
  localparam int unsigned SymbolsW = DEC_FRAME_W + 2;
  localparam int unsigned ProductW = 2 * DEC_DIM_W;
  localparam int unsigned CodeEntryW = LDPC_COL_W + 1 + DEC_COEF_W;
  localparam int unsigned StreamIndexW = STREAMS > 1 ? $clog2(STREAMS) : 1;
  localparam int unsigned ChannelIndexW = CHANNELS > 1 ? $clog2(CHANNELS) : 1;

  // word map
  localparam logic [REG_ADDR_W-1:0] WordInfo = REG_ADDR_W'('h000);
  localparam logic [REG_ADDR_W-1:0] WordError = REG_ADDR_W'('h001);
  localparam logic [REG_ADDR_W-1:0] WordFrames = REG_ADDR_W'('h002);
  localparam logic [REG_ADDR_W-1:0] WordSlips = REG_ADDR_W'('h007);
  localparam int unsigned FormatBase = 'h040;
  localparam int unsigned CodeBase = 'h0C0;
  localparam int unsigned StreamBase = 'h100;
  localparam int unsigned CodeEntriesW = DEC_CODE_ADDR_W;
  localparam logic [1:0] StreamWordCfg = 2'd0;
  localparam logic [1:0] StreamWordRegion = 2'd1;
  localparam logic [1:0] StreamWordStatus = 2'd2;
  localparam int unsigned CodeWordUnused = 3;

  // commit limits
  localparam int unsigned RegionMargin = 192;
  localparam int unsigned UncodedMax = 768;
  localparam int unsigned ContinuousFrameMax = 2 * VIT_WINDOW_MAX;
  localparam int unsigned ContinuousFrameMin = 2 * VIT_WINDOW_MIN;
  localparam int unsigned MaskRowsMax = DEC_ROW_MASK_W;
  localparam int unsigned CheckLast = 5;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECODE,
    ST_STATUS,
    ST_CHECK,
    ST_CODE_REQ,
    ST_CODE_WAIT
  } state_t;

  typedef enum logic [2:0] {
    REG_NONE,
    REG_GLOBAL,
    REG_FORMAT,
    REG_CODE,
    REG_STREAM,
    REG_CODE_MEM
  } reg_kind_t;

  typedef struct packed {
    logic [3:0]  reserved_a;
    logic [7:0]  jobs;
    logic [11:0] mem_words;
    logic [7:0]  streams;
  } info_word_t;

  typedef struct packed {
    logic [16:0]             reserved_a;
    logic [DEC_STREAM_W-1:0] stream;
    logic [3:0]              reserved_b;
    dec_err_t                code;
  } error_word_t;

  // writable bits of each word
  function automatic logic [DataW-1:0] format_mask(input logic [FormatWordW-1:0] word);
    dec_format_ctrl_t  ctrl;
    dec_format_align_t align;
    dec_section_ctrl_t section;
    dec_section_dims_t dims;
    ctrl = '1;
    ctrl.reserved_a = '0;
    ctrl.reserved_b = '0;
    ctrl.reserved_c = '0;
    align = '1;
    align.reserved_a = '0;
    section = '1;
    section.reserved_a = '0;
    section.reserved_b = '0;
    dims = '1;
    dims.reserved_a = '0;
    dims.reserved_b = '0;
    unique case (word)
      4'd0: return ctrl;
      4'd1: return DataW'({DEC_PATTERN_MAX{1'b1}});
      4'd2: return align;
      4'd3: return '0;
      default: begin
        unique case (word[1:0])
          2'd0: return section;
          2'd1: return dims;
          default: return '1;
        endcase
      end
    endcase
  endfunction

  function automatic logic [DataW-1:0] code_mask(input logic [CodeWordW-1:0] word);
    dec_code_ctrl_t ctrl;
    dec_code_size_t size;
    dec_code_list_t list;
    ctrl = '1;
    ctrl.reserved_a = '0;
    size = '1;
    size.reserved_a = '0;
    size.reserved_b = '0;
    list = '1;
    list.reserved_a = '0;
    list.reserved_b = '0;
    unique case (word)
      2'd0: return ctrl;
      2'd1: return size;
      2'd2: return list;
      default: return '0;
    endcase
  endfunction

  function automatic logic [DataW-1:0] cfg_mask();
    dec_stream_cfg_t cfg;
    cfg = '1;
    cfg.reserved_a = '0;
    return cfg;
  endfunction

  function automatic logic [DataW-1:0] region_mask();
    dec_region_t region;
    region = '1;
    region.reserved_a = '0;
    region.reserved_b = '0;
    return region;
  endfunction

  function automatic logic [DataW-1:0] merge(
      input logic [DataW-1:0] old, input logic [DataW-1:0] data, input logic [Bytes-1:0] strobe);
    logic [DataW-1:0] result;
    for (int lane = 0; lane < Bytes; lane++) begin
      result[BYTE_W*lane+:BYTE_W] = strobe[lane] ? data[BYTE_W*lane+:BYTE_W] : old[BYTE_W*lane+:BYTE_W];
    end
    return result;
  endfunction

  // a code slot that a codeword may name
  function automatic logic code_usable(input dec_code_t code);
    logic conv_ok;
    logic ldpc_ok;
    logic gf_ok;
    logic [LDPC_COL_W-1:0] info;
    info = code.size.columns - LDPC_COL_W'(code.size.rows);
    conv_ok = code.size.columns != '0 && code.size.columns <= LDPC_COL_W'(VIT_BLOCK_BITS_MAX);
    ldpc_ok = code.size.columns != '0 && code.size.columns <= LDPC_COL_W'(LDPC_COLS_MAX)
        && code.size.rows != '0 && code.size.rows <= LDPC_ROW_W'(LDPC_ROWS_MAX)
        && LDPC_COL_W'(code.size.rows) < code.size.columns
        && info <= LDPC_COL_W'(DEC_PART_BITS_MAX) && code.list.iter_limit != '0;
    gf_ok = code.size.columns != '0 && code.size.columns <= LDPC_COL_W'(GF_COLS_MAX)
        && code.size.rows != '0 && code.size.rows <= LDPC_ROW_W'(GF_ROWS_MAX)
        && LDPC_COL_W'(code.size.rows) < code.size.columns
        && info <= LDPC_COL_W'(GF_INFO_MAX) && code.list.iter_limit != '0;
    return code.ctrl.code_type == CODE_CONV && conv_ok || code.ctrl.code_type == CODE_LDPC && ldpc_ok
        || code.ctrl.code_type == CODE_GF64 && gf_ok;
  endfunction

  // request
  state_t state_q;
  logic take;
  logic write_q;
  logic [REG_ADDR_W-1:0] addr_q;
  logic [DataW-1:0] wdata_q;
  logic [Bytes-1:0] wstrb_q;

  assign regs.req_ready = rst_n && state_q == ST_IDLE;
  assign take = regs.req_valid && regs.req_ready;

  always_ff @(posedge clk) begin
    if (take) begin
      write_q <= regs.req_write;
      addr_q  <= regs.req_addr;
      wdata_q <= regs.req_wdata;
      wstrb_q <= regs.req_wstrb;
    end
  end

  // decode
  reg_kind_t kind;
  logic [DEC_FORMAT_W-1:0] format_index;
  logic [FormatWordW-1:0] format_word;
  logic [DEC_CODE_W-1:0] code_index;
  logic [CodeWordW-1:0] code_word;
  logic [DEC_STREAM_W-1:0] stream_index;
  logic [1:0] stream_word;
  logic [FormatWordW+DEC_FORMAT_W-1:0] format_offset;
  logic [CodeWordW+DEC_CODE_W-1:0] code_offset;
  logic [DEC_STREAM_W+1:0] stream_offset;

  assign format_offset = addr_q[$bits(format_offset)-1:0] - ($bits(format_offset))'(FormatBase);
  assign code_offset = addr_q[$bits(code_offset)-1:0] - ($bits(code_offset))'(CodeBase);
  assign stream_offset = addr_q[$bits(stream_offset)-1:0] - ($bits(stream_offset))'(StreamBase);
  assign format_index = format_offset[FormatWordW+:DEC_FORMAT_W];
  assign format_word = format_offset[FormatWordW-1:0];
  assign code_index = code_offset[CodeWordW+:DEC_CODE_W];
  assign code_word = code_offset[CodeWordW-1:0];
  assign stream_index = stream_offset[2+:DEC_STREAM_W];
  assign stream_word = stream_offset[1:0];

  always_comb begin
    kind = REG_NONE;
    if (addr_q[REG_ADDR_W-1]) begin
      if (addr_q[REG_ADDR_W-2:CodeEntriesW] == '0) kind = REG_CODE_MEM;
    end else if (addr_q <= WordSlips) begin
      kind = REG_GLOBAL;
    end else if (addr_q >= REG_ADDR_W'(FormatBase) && addr_q < REG_ADDR_W'(CodeBase)) begin
      kind = REG_FORMAT;
    end else if (addr_q >= REG_ADDR_W'(CodeBase)
        && addr_q < REG_ADDR_W'(CodeBase + DEC_CODES * DEC_CODE_WORDS)) begin
      if (code_word != CodeWordW'(CodeWordUnused)) kind = REG_CODE;
    end else if (addr_q >= REG_ADDR_W'(StreamBase)
        && addr_q < REG_ADDR_W'(StreamBase + STREAMS * StreamWords)) begin
      if (stream_word != 2'd3) kind = REG_STREAM;
    end
  end

  // storage
  logic [DataW-1:0] format_words_q[DEC_FORMATS][DEC_FORMAT_WORDS];
  logic [DataW-1:0] code_words_q[DEC_CODES][DEC_CODE_WORDS];
  dec_stream_cfg_t cfg_q[STREAMS];
  dec_region_t region_q[STREAMS];
  error_word_t error_q;
  logic [CounterW-1:0] counters_q[Counters];

  for (genvar f = 0; f < DEC_FORMATS; f++) begin : g_format_out
    dec_format_t value;
    always_comb begin
      value.ctrl = format_words_q[f][0];
      value.pattern = format_words_q[f][1][DEC_PATTERN_MAX-1:0];
      value.align = format_words_q[f][2];
      for (int j = 0; j < DEC_SECTIONS; j++) begin
        value.sections[j].ctrl  = format_words_q[f][4+4*j];
        value.sections[j].dims  = format_words_q[f][5+4*j];
        value.sections[j].split = {format_words_q[f][7+4*j], format_words_q[f][6+4*j]};
      end
    end
    assign formats[f] = value;
  end

  for (genvar d = 0; d < DEC_CODES; d++) begin : g_code_out
    assign codes[d] = '{
            ctrl: code_words_q[d][0],
            size: code_words_q[d][1],
            list: code_words_q[d][2]
        };
  end

  assign stream_cfg = cfg_q;
  assign stream_region = region_q;

  // read value
  info_word_t info_word;
  logic [DataW-1:0] global_value;
  logic [DataW-1:0] read_value;

  assign info_word = '{
          reserved_a: '0,
          jobs: 8'(JOBS),
          mem_words: 12'(MEM_WORDS),
          streams: 8'(STREAMS)
      };

  always_comb begin
    global_value = '0;
    for (int i = 0; i < Counters; i++) begin
      if (addr_q[2:0] == WordFrames[2:0] + 3'(i)) global_value = counters_q[i];
    end
    if (addr_q[2:0] == WordInfo[2:0]) global_value = info_word;
    if (addr_q[2:0] == WordError[2:0]) global_value = error_q;
  end

  // stream words padded to a power of two, the extra entries never selected
  dec_stream_cfg_t cfg_view[1<<StreamIndexW];
  dec_region_t region_view[1<<StreamIndexW];
  dec_stream_cfg_t cfg_read;
  dec_region_t region_read;

  always_comb begin
    for (int s = 0; s < (1 << StreamIndexW); s++) begin
      cfg_view[s] = s < STREAMS ? cfg_q[s] : '0;
      region_view[s] = s < STREAMS ? region_q[s] : '0;
    end
  end

  assign cfg_read = cfg_view[stream_index[StreamIndexW-1:0]];
  assign region_read = region_view[stream_index[StreamIndexW-1:0]];

  always_comb begin
    unique case (kind)
      REG_GLOBAL: read_value = global_value;
      REG_FORMAT: read_value = format_words_q[format_index][format_word];
      REG_CODE: read_value = code_words_q[code_index][code_word];
      REG_STREAM: begin
        if (stream_word == StreamWordCfg) read_value = cfg_read;
        else read_value = region_read;
      end
      default: read_value = '0;
    endcase
  end

  // sequence
  logic [$clog2(CheckLast+1)-1:0] check_count_q;
  logic code_rmw_q;
  logic [DataW-1:0] value_q;
  logic [DataW-1:0] merged;
  logic check_done;
  logic code_full_strobe;
  logic finish;
  logic [DataW-1:0] finish_rdata;

  assign check_done = state_q == ST_CHECK && check_count_q == ($bits(check_count_q))'(CheckLast);
  assign code_full_strobe = &wstrb_q[(CodeEntryW+BYTE_W-1)/BYTE_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      check_count_q <= '0;
      code_rmw_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: if (take) state_q <= ST_DECODE;
        ST_DECODE: begin
          check_count_q <= '0;
          code_rmw_q <= write_q && !code_full_strobe;
          if (kind == REG_CODE_MEM) state_q <= ST_CODE_REQ;
          else if (kind == REG_STREAM && stream_word == StreamWordStatus && !write_q)
            state_q <= ST_STATUS;
          else if (kind == REG_STREAM && stream_word != StreamWordStatus && write_q)
            state_q <= ST_CHECK;
          else state_q <= ST_IDLE;
        end
        ST_STATUS: state_q <= ST_IDLE;
        ST_CHECK: begin
          check_count_q <= check_count_q + 1'b1;
          if (check_done) state_q <= ST_IDLE;
        end
        ST_CODE_REQ: if (code_req_ready) state_q <= ST_CODE_WAIT;
        ST_CODE_WAIT: begin
          if (code_resp_valid) begin
            code_rmw_q <= 1'b0;
            state_q <= code_rmw_q ? ST_CODE_REQ : ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_DECODE) value_q <= read_value;
    else if (state_q == ST_CODE_WAIT && code_resp_valid) value_q <= DataW'(code_resp_rdata);
  end

  assign merged = merge(value_q, wdata_q, wstrb_q);

  // code memory port
  assign code_req_valid = state_q == ST_CODE_REQ;
  assign code_req_write = write_q && !code_rmw_q;
  assign code_req_addr = addr_q[DEC_CODE_ADDR_W-1:0];
  assign code_req_wdata = merged[CodeEntryW-1:0];

  // plain writes, applied in the cycle after decode
  logic write_plain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_plain <= 1'b0;
    end else begin
      write_plain <= state_q == ST_DECODE && write_q && (kind == REG_FORMAT || kind == REG_CODE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < DEC_FORMATS; f++) begin
        for (int i = 0; i < DEC_FORMAT_WORDS; i++) format_words_q[f][i] <= '0;
      end
      for (int d = 0; d < DEC_CODES; d++) begin
        for (int i = 0; i < DEC_CODE_WORDS; i++) code_words_q[d][i] <= '0;
      end
    end else if (write_plain) begin
      if (kind == REG_FORMAT)
        format_words_q[format_index][format_word] <= merged & format_mask(format_word);
      else code_words_q[code_index][code_word] <= merged & code_mask(code_word);
    end
  end

  // commit check, stage 1: the pair of words after the write
  dec_stream_cfg_t check_cfg_q;
  dec_region_t check_region_q;
  logic [DEC_STREAM_W-1:0] check_stream_q;
  logic check_cfg_word_q;

  always_ff @(posedge clk) begin
    if (state_q == ST_CHECK && check_count_q == '0) begin
      check_cfg_q <= stream_word == StreamWordCfg ? merged & cfg_mask() : cfg_read;
      check_region_q <= stream_word == StreamWordRegion ? merged & region_mask() : region_read;
      check_stream_q <= stream_index;
      check_cfg_word_q <= stream_word == StreamWordCfg;
    end
  end

  // stage 2: format, channel and region end
  // verilator lint_off UNUSEDSIGNAL
  // the check reads the frame and section fields only
  dec_format_t selected;
  dec_format_ctrl_t fmt_q;
  // verilator lint_on UNUSEDSIGNAL
  dec_section_ctrl_t [DEC_SECTIONS-1:0] fmt_section_q;
  dec_section_dims_t [DEC_SECTIONS-1:0] fmt_dims_q;
  logic four_quad_q;
  logic [DEC_WORD_ADDR_W+1:0] region_end_q;
  // verilator lint_off UNUSEDSIGNAL
  // a small build reads the low bits only
  logic [CH_W-1:0] check_ch;
  // verilator lint_on UNUSEDSIGNAL

  logic [(1<<ChannelIndexW)-1:0] four_quad_view;

  assign four_quad_view = ($bits(four_quad_view))'(chan_four_quad);
  assign selected = formats[check_cfg_q.format];
  assign check_ch = check_stream_q < DEC_STREAM_W'(CHANNELS) ? CH_W'(check_stream_q)
      : CH_W'(check_stream_q - DEC_STREAM_W'(CHANNELS) + DEC_STREAM_W'(L1_CHANNELS));

  always_ff @(posedge clk) begin
    fmt_q <= selected.ctrl;
    for (int j = 0; j < DEC_SECTIONS; j++) begin
      fmt_section_q[j] <= selected.sections[j].ctrl;
      fmt_dims_q[j] <= selected.sections[j].dims;
    end
    four_quad_q <= four_quad_view[check_ch[ChannelIndexW-1:0]];
    region_end_q <= (DEC_WORD_ADDR_W + 2)'(check_region_q.base) + (DEC_WORD_ADDR_W + 2)'(check_region_q.size);
  end

  // stage 3: frame checks, section products and code slots
  logic [DEC_SECTIONS-1:0][ProductW-1:0] product_q;
  logic [DEC_SECTIONS-1:0] code0_usable_q;
  logic [DEC_SECTIONS-1:0] code1_usable_q;
  logic [DEC_SECTIONS-1:0] active_q;
  logic frame_bad_q;
  logic region_bad_q;
  logic polarity_bad_q;
  logic continuous_bad_q;
  logic pattern_bad_q;
  logic code0_conv;
  logic [SymbolsW-1:0] region_symbols;
  logic [SymbolsW-1:0] region_needed;

  assign code0_conv = codes[fmt_section_q[0].code0].ctrl.code_type == CODE_CONV;
  assign region_symbols = SymbolsW'(check_region_q.size) << $clog2(DEC_WORD_SYMBOLS);
  assign region_needed = SymbolsW'(fmt_q.frame_len) + SymbolsW'(RegionMargin);

  always_ff @(posedge clk) begin
    for (int j = 0; j < DEC_SECTIONS; j++) begin
      product_q[j] <= fmt_dims_q[j].rows * fmt_dims_q[j].columns;
      code0_usable_q[j] <= code_usable(codes[fmt_section_q[j].code0]);
      code1_usable_q[j] <= code_usable(codes[fmt_section_q[j].code1]) || !fmt_section_q[j].two;
      active_q[j] <= 2'(j) < fmt_q.sections;
    end
    frame_bad_q <= fmt_q.frame_len == '0 || fmt_q.frame_len > DEC_FRAME_W'(DEC_FRAME_MAX)
        || fmt_q.align == 2'd3;
    continuous_bad_q <= fmt_q.continuous && (fmt_q.align == ALIGN_PATTERN
        || fmt_q.sections != 2'd1 || fmt_section_q[0].kind != SECTION_CONTINUOUS
        || !code0_conv || fmt_q.frame_len[0] || fmt_q.frame_len > DEC_FRAME_W'(ContinuousFrameMax)
        || fmt_q.frame_len < DEC_FRAME_W'(ContinuousFrameMin));
    pattern_bad_q <= fmt_q.align == ALIGN_PATTERN && (fmt_q.pattern_len == '0
        || fmt_q.pattern_len > DEC_PATTERN_LEN_W'(DEC_PATTERN_MAX)
        || DEC_FRAME_W'(fmt_q.pattern_len) > fmt_q.frame_len);
    region_bad_q <= check_region_q.size == '0 || region_end_q > (DEC_WORD_ADDR_W + 2)'(MEM_WORDS)
        || region_symbols < region_needed;
    polarity_bad_q <= fmt_q.align == ALIGN_SECONDARY && !four_quad_q;
  end

  // stage 4: each section's checks and symbols
  logic [DEC_SECTIONS-1:0] section_bad_q;
  logic [DEC_SECTIONS-1:0][DEC_FRAME_W-1:0] section_symbols_q;
  logic blocks_bad_q;
  logic late_continuous_q;
  logic [1:0] late_sections_q;
  logic [DEC_FRAME_W-1:0] late_frame_len_q;
  dec_section_kind_t [DEC_SECTIONS-1:0] late_kind_q;
  logic [DEC_SECTIONS-1:0][DEC_FRAME_W-1:0] late_length_q;
  logic [DEC_SECTIONS-1:0] late_mask_split_q;
  logic [DEC_SECTIONS-1:0][DEC_DIM_W-1:0] late_rows_q;
  logic [DEC_SECTIONS-1:0][DEC_DIM_W-1:0] late_columns_q;

  always_ff @(posedge clk) begin
    late_continuous_q <= fmt_q.continuous;
    late_sections_q   <= fmt_q.sections;
    late_frame_len_q  <= fmt_q.frame_len;
    for (int j = 0; j < DEC_SECTIONS; j++) begin
      late_kind_q[j] <= fmt_section_q[j].kind;
      late_length_q[j] <= fmt_section_q[j].length;
      late_mask_split_q[j] <= fmt_section_q[j].mask_split;
      late_rows_q[j] <= fmt_dims_q[j].rows;
      late_columns_q[j] <= fmt_dims_q[j].columns;
    end
  end

  logic [DEC_SECTIONS-1:0] section_bad;
  logic [DEC_SECTIONS-1:0][DEC_FRAME_W-1:0] section_symbols;

  always_comb begin
    for (int j = 0; j < DEC_SECTIONS; j++) begin
      logic too_big;
      too_big = product_q[j] > ProductW'(DEC_INTERLEAVER_MAX);
      unique case (late_kind_q[j])
        SECTION_UNCODED: begin
          section_bad[j] = late_length_q[j] == '0 || late_length_q[j] > DEC_FRAME_W'(UncodedMax);
          section_symbols[j] = late_length_q[j];
        end
        SECTION_INTERLEAVER: begin
          section_bad[j] = late_rows_q[j] == '0 || late_columns_q[j] == '0 || too_big
              || late_mask_split_q[j] && late_rows_q[j] > DEC_DIM_W'(MaskRowsMax)
              || !code0_usable_q[j] || !code1_usable_q[j];
          section_symbols[j] = too_big ? '0 : product_q[j][DEC_FRAME_W-1:0];
        end
        default: begin
          section_bad[j] = 1'b1;
          section_symbols[j] = '0;
        end
      endcase
      section_bad[j] = section_bad[j] && active_q[j];
      if (!active_q[j]) section_symbols[j] = '0;
    end
  end

  always_ff @(posedge clk) begin
    section_bad_q <= section_bad;
    section_symbols_q <= section_symbols;
    blocks_bad_q <= !late_continuous_q && late_sections_q == '0;
  end

  // stage 5: the first two sections' symbols
  logic [SymbolsW-1:0] first_symbols_q;
  logic [DEC_FRAME_W-1:0] last_symbols_q;
  logic sections_bad_q;

  always_ff @(posedge clk) begin
    first_symbols_q <= SymbolsW'(section_symbols_q[0]) + SymbolsW'(section_symbols_q[1]);
    last_symbols_q  <= section_symbols_q[2];
    sections_bad_q  <= !late_continuous_q && (blocks_bad_q || |section_bad_q);
  end

  // stage 6: verdict
  dec_err_t verdict;
  logic [SymbolsW-1:0] frame_symbols;
  logic format_bad;

  assign frame_symbols = first_symbols_q + SymbolsW'(last_symbols_q);
  assign format_bad = frame_bad_q || continuous_bad_q || pattern_bad_q || sections_bad_q
      || !late_continuous_q && frame_symbols > SymbolsW'(late_frame_len_q);

  always_comb begin
    verdict = DEC_OK;
    if (check_cfg_q.enable) begin
      if (region_bad_q) verdict = DEC_ERR_REGION;
      else if (format_bad) verdict = DEC_ERR_FORMAT;
      else if (polarity_bad_q) verdict = DEC_ERR_POLARITY;
    end
  end

  // stream words, commits and refusals
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        cfg_q[s] <= '0;
        region_q[s] <= '0;
      end
      error_q <= '0;
      commit_valid <= 1'b0;
      irq_cfg_error <= 1'b0;
    end else begin
      commit_valid  <= 1'b0;
      irq_cfg_error <= 1'b0;
      if (check_done) begin
        if (verdict == DEC_OK) begin
          if (check_cfg_word_q) cfg_q[check_stream_q[StreamIndexW-1:0]] <= check_cfg_q;
          else region_q[check_stream_q[StreamIndexW-1:0]] <= check_region_q;
          commit_valid <= 1'b1;
        end else begin
          error_q <= '{reserved_a: '0, stream: check_stream_q, reserved_b: '0, code: verdict};
          irq_cfg_error <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) commit_stream <= '0;
    else if (check_done) commit_stream <= check_stream_q;
  end

  // event counters
  logic [Counters-1:0] events_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q <= '0;
      for (int i = 0; i < Counters; i++) counters_q[i] <= '0;
    end else begin
      events_q <= {ev_slip, ev_fail, ev_lost, ev_flushed, ev_drop, ev_frame};
      for (int i = 0; i < Counters; i++) counters_q[i] <= counters_q[i] + CounterW'(events_q[i]);
    end
  end

  // status lookup
  assign status_stream = stream_index;

  // answers
  logic resp_valid_q;
  logic resp_err_q;
  logic [DataW-1:0] resp_rdata_q;

  always_comb begin
    finish = 1'b0;
    finish_rdata = '0;
    unique case (state_q)
      ST_DECODE: begin
        finish = !(kind == REG_CODE_MEM || kind == REG_STREAM && (stream_word == StreamWordStatus) != write_q);
        finish_rdata = write_q ? '0 : read_value;
      end
      ST_STATUS: begin
        finish = 1'b1;
        finish_rdata = status_word;
      end
      ST_CHECK: finish = check_done;
      ST_CODE_WAIT: begin
        finish = code_resp_valid && !code_rmw_q;
        finish_rdata = write_q ? '0 : DataW'(code_resp_rdata);
      end
      default:  ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= finish;
    end
    if (finish) begin
      resp_err_q   <= kind == REG_NONE;
      resp_rdata_q <= finish_rdata;
    end
  end

  assign regs.resp_valid = resp_valid_q && rst_n;
  assign regs.resp_err   = resp_err_q;
  assign regs.resp_rdata = resp_rdata_q;

endmodule
