package rb_dec_pkg;
  import rb_pkg::*;

  // soft symbols
  localparam int unsigned DEC_STREAM_W = 7;
  localparam int unsigned DEC_SOFT_W = 4;
  localparam int unsigned DEC_SOFT_MAX = 7;
  localparam int unsigned DEC_MEAN_W = SYM_SUM_W;
  localparam int unsigned DEC_MEAN_SHIFT = 4;
  localparam int unsigned DEC_SCALED_W = DEC_MEAN_W + 3;

  // symbol memory, 64 symbols a word
  localparam int unsigned DEC_WORD_SYMBOLS = 64;
  localparam int unsigned DEC_WORD_W = DEC_WORD_SYMBOLS * DEC_SOFT_W;
  localparam int unsigned DEC_WORD_ADDR_W = 11;
  localparam int unsigned DEC_REGION_SIZE_W = 12;
  localparam int unsigned DEC_SYM_ADDR_W = DEC_WORD_ADDR_W + 6;

  // formats, sections and codes
  localparam int unsigned DEC_FORMATS = 8;
  localparam int unsigned DEC_FORMAT_W = 3;
  localparam int unsigned DEC_SECTIONS = 3;
  localparam int unsigned DEC_FORMAT_WORDS = 16;
  localparam int unsigned DEC_CODES = 8;
  localparam int unsigned DEC_CODE_W = 3;
  localparam int unsigned DEC_CODE_WORDS = 4;
  localparam int unsigned DEC_FRAME_MAX = 2048;
  localparam int unsigned DEC_FRAME_W = 12;
  localparam int unsigned DEC_PATTERN_MAX = 24;
  localparam int unsigned DEC_PATTERN_LEN_W = 5;
  localparam int unsigned DEC_INTERLEAVER_MAX = 2048;
  localparam int unsigned DEC_DIM_W = 12;
  localparam int unsigned DEC_ROW_MASK_W = 64;
  localparam int unsigned DEC_PART_BITS_MAX = 768;
  localparam int unsigned DEC_PART_BITS_W = 10;
  localparam int unsigned DEC_MISS_W = 4;
  localparam int unsigned DEC_FRAME_NUM_W = 16;
  localparam int unsigned DEC_PART_W = 4;
  localparam int unsigned DEC_BUF_SYMBOLS = 2048;
  localparam int unsigned DEC_BUF_ADDR_W = 11;

  // convolutional code, K = 7, rate 1/2
  localparam int unsigned VIT_K = 7;
  localparam int unsigned VIT_STATES = 64;
  localparam int unsigned VIT_STATE_W = 6;
  localparam int unsigned VIT_TAIL = 6;
  localparam int unsigned VIT_METRIC_W = 13;
  localparam int unsigned VIT_SAVE_W = 7;
  localparam int unsigned VIT_START_METRIC = 128;
  localparam int unsigned VIT_DEPTH = 64;
  localparam int unsigned VIT_STEPS_MAX = 512;
  localparam int unsigned VIT_STEP_W = 10;
  localparam int unsigned VIT_BLOCK_BITS_MAX = 506;
  localparam int unsigned VIT_WINDOW_MAX = 448;
  localparam int unsigned VIT_WINDOW_MIN = VIT_DEPTH + 1;
  localparam int unsigned VIT_COST_W = 16;

  // binary LDPC
  localparam int unsigned LDPC_COLS_MAX = 1200;
  localparam int unsigned LDPC_ROWS_MAX = 600;
  localparam int unsigned LDPC_COL_W = 11;
  localparam int unsigned LDPC_ROW_W = 10;
  localparam int unsigned LDPC_DEGREE_MAX = 32;
  localparam int unsigned LDPC_L_W = 8;
  localparam int unsigned LDPC_LOAD_SHIFT = 2;
  localparam int unsigned LDPC_R_W = 6;
  localparam int unsigned LDPC_ITER_W = 5;
  localparam int unsigned DEC_CODE_ENTRIES = 8192;
  localparam int unsigned DEC_CODE_ADDR_W = 13;
  localparam int unsigned DEC_COEF_W = 6;

  typedef enum logic [1:0] {
    ALIGN_NONE      = 2'd0,
    ALIGN_PATTERN   = 2'd1,
    ALIGN_SECONDARY = 2'd2
  } dec_align_t;

  typedef enum logic [1:0] {
    SECTION_UNCODED     = 2'd0,
    SECTION_INTERLEAVER = 2'd1,
    SECTION_CONTINUOUS  = 2'd2
  } dec_section_kind_t;

  typedef enum logic [1:0] {
    CODE_NONE = 2'd0,
    CODE_CONV = 2'd1,
    CODE_LDPC = 2'd2,
    CODE_GF64 = 2'd3
  } dec_code_type_t;

  typedef enum logic [3:0] {
    DEC_OK           = 4'd0,
    DEC_ERR_REGION   = 4'd1,
    DEC_ERR_FORMAT   = 4'd2,
    DEC_ERR_POLARITY = 4'd3
  } dec_err_t;

  // format word 0
  typedef struct packed {
    logic [DEC_MISS_W-1:0]        miss_limit;
    logic [1:0]                   reserved_a;
    logic [1:0]                   sections;
    logic [2:0]                   reserved_b;
    logic [DEC_PATTERN_LEN_W-1:0] pattern_len;
    logic [DEC_FRAME_W-1:0]       frame_len;
    logic                         reserved_c;
    logic continuous;
    dec_align_t                   align;
  } dec_format_ctrl_t;

  // format word 2
  typedef struct packed {
    logic [3:0]           slip_windows;
    logic [11:0]          slip_cost;
    logic [4:0]           reserved_a;
    logic [SEC_IDX_W-1:0] sec_start;
  } dec_format_align_t;

  // section word 0
  typedef struct packed {
    logic [7:0]             reserved_a;
    logic [DEC_FRAME_W-1:0] length;
    logic                   reserved_b;
    logic [DEC_CODE_W-1:0]  code1;
    logic [DEC_CODE_W-1:0]  code0;
    logic                   mask_split;
    logic                   two;
    logic                   by_columns;
    dec_section_kind_t      kind;
  } dec_section_ctrl_t;

  // section word 1
  typedef struct packed {
    logic [3:0]           reserved_a;
    logic [DEC_DIM_W-1:0] columns;
    logic [3:0]           reserved_b;
    logic [DEC_DIM_W-1:0] rows;
  } dec_section_dims_t;

  typedef struct packed {
    dec_section_ctrl_t         ctrl;
    dec_section_dims_t         dims;
    logic [DEC_ROW_MASK_W-1:0] split;
  } dec_section_t;

  typedef struct packed {
    dec_format_ctrl_t                ctrl;
    logic [DEC_PATTERN_MAX-1:0]      pattern;
    dec_format_align_t               align;
    dec_section_t [DEC_SECTIONS-1:0] sections;
  } dec_format_t;

  // code descriptor words 0 to 2
  typedef struct packed {
    logic [13:0]      reserved_a;
    logic             inv1;
    logic             inv0;
    logic [VIT_K-1:0] g1;
    logic [VIT_K-1:0] g0;
    dec_code_type_t   code_type;
  } dec_code_ctrl_t;

  typedef struct packed {
    logic [5:0]            reserved_a;
    logic [LDPC_ROW_W-1:0] rows;
    logic [4:0]            reserved_b;
    logic [LDPC_COL_W-1:0] columns;
  } dec_code_size_t;

  typedef struct packed {
    logic [10:0]                reserved_a;
    logic [LDPC_ITER_W-1:0]     iter_limit;
    logic [2:0]                 reserved_b;
    logic [DEC_CODE_ADDR_W-1:0] base;
  } dec_code_list_t;

  typedef struct packed {
    dec_code_ctrl_t ctrl;
    dec_code_size_t size;
    dec_code_list_t list;
  } dec_code_t;

  // stream words 0 and 1
  typedef struct packed {
    logic [27:0]             reserved_a;
    logic [DEC_FORMAT_W-1:0] format;
    logic                    enable;
  } dec_stream_cfg_t;

  typedef struct packed {
    logic [3:0]                   reserved_a;
    logic [DEC_REGION_SIZE_W-1:0] size;
    logic [4:0]                   reserved_b;
    logic [DEC_WORD_ADDR_W-1:0]   base;
  } dec_region_t;

  // a complete frame or continuous window, from the stream front to the job path
  typedef struct packed {
    logic [DEC_STREAM_W-1:0]    stream;
    logic [CH_W-1:0]            ch;
    logic                       lobe;
    logic [GEN_W-1:0]           gen;
    logic                       first;
    logic [DEC_FORMAT_W-1:0]    format;
    dec_region_t                region;
    logic [DEC_SYM_ADDR_W-1:0]  start;
    logic [DEC_FRAME_NUM_W-1:0] frame;
    logic [SCOUNT_W-1:0]        last_index;
    logic                       inverted;
    logic                       polarity;
    logic                       pattern_missed;
  } dec_job_t;

  // decoded-frame record, beat 0 bits 127:64 and beat 1 bits 63:0
  typedef struct packed {
    logic [DEC_FRAME_NUM_W-1:0] frame;
    logic [1:0]                 kind;
    logic [DEC_PART_W-1:0]      part;
    logic [SCOUNT_W-1:0]        last_index;
  } dec_rec_time_t;

  typedef struct packed {
    logic [VIT_COST_W-1:0]      cost;
    logic [9:0]                 reserved_a;
    logic [LDPC_ITER_W-1:0]     iterations;
    logic                       syndrome_zero;
    logic [13:0]                reserved_b;
    logic [1:0]                 section;
    logic [DEC_FORMAT_W-1:0]    format;
    logic                       codeword;
    logic [1:0]                 reserved_c;
    logic [DEC_PART_BITS_W-1:0] bits;
  } dec_rec_part_t;

  // GF(64) LDPC
  localparam int unsigned GF_BITS = 6;
  localparam int unsigned GF_SIZE = 64;
  localparam int unsigned GF_ORDER = GF_SIZE - 1;
  localparam logic [GF_BITS:0] GF_POLY = 7'b1000011;
  localparam int unsigned GF_COLS_MAX = 200;
  localparam int unsigned GF_ROWS_MAX = 100;
  localparam int unsigned GF_INFO_MAX = 128;
  localparam int unsigned GF_COL_W = 8;
  localparam int unsigned GF_ROW_W = 7;
  localparam int unsigned GF_DEGREE_MAX = 8;
  localparam int unsigned GF_ENTRIES_MAX = 512;
  localparam int unsigned GF_ENTRY_W = 9;
  localparam int unsigned GF_VALUE_W = 6;
  localparam int unsigned GF_VALUE_MAX = 63;
  localparam int unsigned GF_CHANNEL_MAX = 42;

  typedef logic [GF_BITS-1:0] gf_elem_t;
  typedef logic [GF_SIZE-1:0][GF_VALUE_W-1:0] gf_vector_t;

  // field product by shift and reduce, pure logic
  function automatic gf_elem_t gf_mul(gf_elem_t a, gf_elem_t b);
    logic [GF_BITS:0] acc;
    logic [GF_BITS:0] term;
    acc  = '0;
    term = {1'b0, a};
    for (int i = 0; i < GF_BITS; i++) begin
      if (b[i]) acc = acc ^ term;
      term = term << 1;
      if (term[GF_BITS]) term = term ^ GF_POLY;
    end
    return acc[GF_BITS-1:0];
  endfunction

  // a^k for k in 0 to 62
  function automatic gf_elem_t gf_exp(logic [GF_BITS-1:0] k);
    gf_elem_t power;
    power = gf_elem_t'(1);
    for (int i = 0; i < GF_ORDER; i++) begin
      if (i < int'(k)) power = gf_mul(power, gf_elem_t'(2));
    end
    return power;
  endfunction

  // log of a non-zero element, 0 to 62
  function automatic logic [GF_BITS-1:0] gf_log(gf_elem_t value);
    logic [GF_BITS-1:0] k;
    k = '0;
    for (int i = 0; i < GF_ORDER; i++) begin
      if (gf_exp(GF_BITS'(i)) == value) k = GF_BITS'(i);
    end
    return k;
  endfunction

endpackage
