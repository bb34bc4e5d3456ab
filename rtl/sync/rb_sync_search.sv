module rb_sync_search
  import rb_pkg::*;
  import rb_sync_pkg::*;
#(
    parameter int unsigned CHANNELS = 80
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               win_en,
    input  logic                               win_we,
    // verilator lint_off UNUSEDSIGNAL
    // a small build ignores the channel number's high bits
    input  logic             [       CH_W-1:0] win_ch,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               win_buffer,
    input  logic             [SEC_WIN_MAX-1:0] win_wdata,
    output logic             [SEC_WIN_MAX-1:0] win_rdata,
    input  logic                               request_valid,
    input  search_request_t                    request,
    input  logic                               drop_valid,
    input  logic             [       CH_W-1:0] drop_ch,
    input  logic                               result_ch_valid,
    input  logic             [       CH_W-1:0] result_ch,
    output logic                               result_valid,
    output search_result_t                     result,
    input  logic                               consume_valid,
    input  logic             [       CH_W-1:0] consume_ch,
    input  logic             [ SYNC_TOL_W-1:0] tol_signed,
    input  logic             [ SYNC_TOL_W-1:0] tol_magnitude,
           rb_sec_rd_if.sync                   sec_rd
);

  // slot memories are a power of two deep, so that a channel number is their address
  localparam int SlotDepth = CHANNELS < 2 ? 2 : 1 << $clog2(CHANNELS);
  localparam int SlotAddrW = $clog2(SlotDepth);
  localparam int SlotWidth = 64;
  // the window memory stays within the wrapper's flop limit or fills whole macros
  localparam int FlopLimitBits = 4096;
  localparam int WindowMacroDepth = 64;
  localparam int WindowDepth = 2 * SlotDepth * SEC_WIN_MAX <= FlopLimitBits ||
      2 * SlotDepth >= WindowMacroDepth ? 2 * SlotDepth : WindowMacroDepth;
  localparam int WindowAddrW = $clog2(WindowDepth);

  typedef struct packed {
    logic [GEN_W-1:0]           gen;
    logic                       buffer;
    logic [SEC_IDX_W-1:0]       first;
    logic [SEC_IDX_W-1:0]       base;
    logic [SEC_LEN_W-1:0]       len;
    logic                       magnitude;
    logic [SEC_WIN_COUNT_W-1:0] window;
  } slot_t;

  localparam int SlotBits = $bits(slot_t);
  localparam int ResultBits = $bits(search_result_t);

  if (SlotBits > SlotWidth || ResultBits > SlotWidth) begin : g_slot_width
    $fatal(1, "rb_sync_search: a slot does not fit %0d bits", SlotWidth);
  end

  typedef enum logic [1:0] {
    SEARCH_IDLE,
    SEARCH_SLOT,
    SEARCH_FETCH,
    SEARCH_SCORE
  } search_state_t;

  search_state_t state_q;
  logic [CH_W-1:0] ch_q;
  slot_t slot_q;
  logic killed_q;
  logic [SYNC_TOL_W-1:0] tol_signed_q;
  logic [SYNC_TOL_W-1:0] tol_magnitude_q;

  logic drop_hit;
  logic take;

  assign drop_hit = drop_valid && drop_ch == ch_q && state_q != SEARCH_IDLE;

  // request flags
  logic [CHANNELS-1:0] queued_q;
  logic [CHANNELS-1:0] queued_next;
  logic [CHANNELS-1:0] grant_q;
  logic [    CH_W-1:0] grant_ch_q;
  logic                grant_valid_q;

  always_comb begin
    queued_next = queued_q;
    if (take) queued_next = queued_next & ~grant_q;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (drop_valid && drop_ch == CH_W'(ch)) queued_next[ch] = 1'b0;
      if (request_valid && request.ch == CH_W'(ch)) queued_next[ch] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) queued_q <= '0;
    else queued_q <= queued_next;
  end

  // round robin over the flags, one cycle behind them; the first flag above the
  // last channel taken and the first flag of all are found side by side
  logic [CHANNELS-1:0] above_q;
  logic [CHANNELS-1:0] pick;
  logic [    CH_W-1:0] pick_ch;

  function automatic logic [CH_W-1:0] encode(input logic [CHANNELS-1:0] one_hot);
    logic [CH_W-1:0] ch;
    ch = '0;
    for (int index = 0; index < CHANNELS; index++) begin
      if (one_hot[index]) ch = ch | CH_W'(index);
    end
    return ch;
  endfunction

  always_comb begin
    logic [CHANNELS-1:0] masked;
    logic [CHANNELS-1:0] pick_above;
    logic [CHANNELS-1:0] pick_any;

    masked = queued_q & above_q;
    pick_above = masked & (~masked + CHANNELS'(1));
    pick_any = queued_q & (~queued_q + CHANNELS'(1));
    pick = |masked ? pick_above : pick_any;
    pick_ch = |masked ? encode(pick_above) : encode(pick_any);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_q <= '0;
      grant_ch_q <= '0;
      above_q <= '1;
    end else begin
      grant_valid_q <= |queued_q;
      grant_q <= pick;
      grant_ch_q <= pick_ch;
      if (take) above_q <= ~(grant_q | (grant_q - CHANNELS'(1)));
    end
  end

  // take a request: the slot read needs the port that a new request writes
  logic write_pending_q;

  assign take = state_q == SEARCH_IDLE && grant_valid_q && |(queued_q & grant_q) &&
      !request_valid && !(drop_valid && drop_ch == grant_ch_q) && !write_pending_q;

  // request slots
  logic                  slot_en;
  logic  [SlotAddrW-1:0] slot_addr;
  slot_t                 slot_wdata;
  // verilator lint_off UNUSEDSIGNAL
  // the slot memory is wider than a slot
  logic  [SlotWidth-1:0] slot_rdata;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    slot_wdata.gen = request.gen;
    slot_wdata.buffer = request.buffer;
    slot_wdata.first = request.first;
    slot_wdata.base = request.base;
    slot_wdata.len = request.len;
    slot_wdata.magnitude = request.magnitude;
    slot_wdata.window = request.window;
  end

  assign slot_en   = request_valid || take;
  assign slot_addr = request_valid ? SlotAddrW'(request.ch) : SlotAddrW'(grant_ch_q);

  rb_ram_sp #(
      .DEPTH(SlotDepth),
      .WIDTH(SlotWidth)
  ) u_slots (
      .clk  (clk),
      .en   (slot_en),
      .we   (request_valid),
      .addr (slot_addr),
      .wdata(SlotWidth'(slot_wdata)),
      .rdata(slot_rdata)
  );

  // window buffers, the pipeline's access first
  logic                   window_read;
  logic                   window_en;
  logic [WindowAddrW-1:0] window_addr;
  logic                   window_issued_q;
  logic                   window_capture_q;
  logic                   window_done_q;

  assign window_read = state_q == SEARCH_FETCH && !window_issued_q && !win_en;
  assign window_en = win_en || window_read;
  assign window_addr = win_en ? WindowAddrW'({SlotAddrW'(win_ch), win_buffer}) :
      WindowAddrW'({SlotAddrW'(ch_q), slot_q.buffer});

  rb_ram_sp #(
      .DEPTH(WindowDepth),
      .WIDTH(SEC_WIN_MAX)
  ) u_windows (
      .clk  (clk),
      .en   (window_en),
      .we   (win_en && win_we),
      .addr (window_addr),
      .wdata(win_wdata),
      .rdata(win_rdata)
  );

  // secondary memory reads, eight words in order
  logic                  sec_valid_q;
  logic [SEC_WORD_W-1:0] sec_word_q;
  logic [SEC_WORD_W-1:0] resp_word_q;
  logic                  code_done_q;

  assign sec_rd.valid = sec_valid_q;
  assign sec_rd.ch    = ch_q;
  assign sec_rd.word  = sec_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec_valid_q <= 1'b0;
      sec_word_q  <= '0;
      resp_word_q <= '0;
      code_done_q <= 1'b0;
    end else if (take) begin
      sec_valid_q <= 1'b1;
      sec_word_q  <= '0;
      resp_word_q <= '0;
      code_done_q <= 1'b0;
    end else begin
      if (sec_rd.valid && sec_rd.ready) begin
        sec_word_q <= sec_word_q + SEC_WORD_W'(1);
        if (sec_word_q == SEC_WORD_W'(SEC_CODE_WORDS - 1)) sec_valid_q <= 1'b0;
      end
      if (sec_rd.resp_valid) begin
        resp_word_q <= resp_word_q + SEC_WORD_W'(1);
        if (resp_word_q == SEC_WORD_W'(SEC_CODE_WORDS - 1)) code_done_q <= 1'b1;
      end
    end
  end

  // search sequence
  logic                   score_start;
  logic                   score_abort;
  logic                   score_done;
  logic                   score_lock;
  logic [  SEC_IDX_W-1:0] score_hypothesis;
  logic [SEC_SCORE_W-1:0] score_best;
  logic [SEC_SCORE_W-1:0] score_second;

  // a drop in the cycle that starts the scoring ends it one cycle later
  assign score_start = state_q == SEARCH_FETCH && window_done_q && code_done_q && !killed_q;
  assign score_abort = state_q == SEARCH_SCORE && (drop_hit || killed_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SEARCH_IDLE;
      killed_q <= 1'b0;
      window_issued_q <= 1'b0;
      window_capture_q <= 1'b0;
      window_done_q <= 1'b0;
    end else begin
      window_capture_q <= window_read;
      if (window_read) window_issued_q <= 1'b1;
      if (window_capture_q) window_done_q <= 1'b1;
      if (drop_hit) killed_q <= 1'b1;
      case (state_q)
        SEARCH_IDLE: begin
          if (take) begin
            state_q <= SEARCH_SLOT;
            killed_q <= 1'b0;
            window_issued_q <= 1'b0;
            window_done_q <= 1'b0;
          end
        end
        SEARCH_SLOT: state_q <= SEARCH_FETCH;
        SEARCH_FETCH: begin
          if (window_done_q && code_done_q) begin
            state_q <= killed_q ? SEARCH_IDLE : SEARCH_SCORE;
          end
        end
        SEARCH_SCORE: begin
          if (score_done || score_abort) state_q <= SEARCH_IDLE;
        end
        default: state_q <= SEARCH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      ch_q <= grant_ch_q;
      tol_signed_q <= tol_signed;
      tol_magnitude_q <= tol_magnitude;
    end
    if (state_q == SEARCH_SLOT) slot_q <= slot_t'(slot_rdata[SlotBits-1:0]);
  end

  rb_sync_search_score u_score (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_we    (sec_rd.resp_valid),
      .code_word  (resp_word_q),
      .code_data  (sec_rd.resp_data),
      .window_we  (window_capture_q),
      .window_data(win_rdata),
      .start      (score_start),
      .abort      (score_abort),
      .first      (slot_q.first),
      .base       (slot_q.base),
      .len        (slot_q.len),
      .window     (slot_q.window),
      .magnitude  (slot_q.magnitude),
      .tolerance  (slot_q.magnitude ? tol_magnitude_q : tol_signed_q),
      .done       (score_done),
      .lock       (score_lock),
      .hypothesis (score_hypothesis),
      .best       (score_best),
      .second     (score_second)
  );

  // result write, held while the pipeline looks a result up
  logic           [CH_W-1:0] write_ch_q;
  search_result_t            write_data_q;
  logic                      write_now;
  logic                      write_drop;

  assign write_drop = drop_valid && drop_ch == write_ch_q;
  assign write_now  = write_pending_q && !result_ch_valid && !write_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) write_pending_q <= 1'b0;
    else if (score_done && score_lock && !score_abort) write_pending_q <= 1'b1;
    else if (write_now || write_drop) write_pending_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (score_done) begin
      write_ch_q <= ch_q;
      write_data_q.gen <= slot_q.gen;
      write_data_q.hypothesis <= score_hypothesis;
      write_data_q.best <= score_best;
      write_data_q.second <= score_second;
    end
  end

  // result flags; a write wins over a consume of the same channel
  logic [CHANNELS-1:0] held_q;
  logic [CHANNELS-1:0] held_next;
  logic                looked_up;

  always_comb begin
    held_next = held_q;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (consume_valid && consume_ch == CH_W'(ch)) held_next[ch] = 1'b0;
      if (drop_valid && drop_ch == CH_W'(ch)) held_next[ch] = 1'b0;
      if (write_now && write_ch_q == CH_W'(ch)) held_next[ch] = 1'b1;
    end
  end

  logic [(1<<CH_W)-1:0] held_wide;

  assign held_wide = (1 << CH_W)'(held_q);

  // a lookup holds the write back, so only a consume or a drop in the same cycle can change
  // the flag it reads; taking the flag by index keeps the lookup a mux tree
  always_comb begin
    looked_up = held_wide[result_ch] &&
        !(consume_valid && consume_ch == result_ch) && !(drop_valid && drop_ch == result_ch);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
      result_valid <= 1'b0;
    end else begin
      held_q <= held_next;
      result_valid <= result_ch_valid && looked_up;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // the result memory is wider than a result
  logic [SlotWidth-1:0] result_rdata;
  // verilator lint_on UNUSEDSIGNAL

  rb_ram_sp #(
      .DEPTH(SlotDepth),
      .WIDTH(SlotWidth)
  ) u_results (
      .clk  (clk),
      .en   (result_ch_valid || write_now),
      .we   (write_now),
      .addr (write_now ? SlotAddrW'(write_ch_q) : SlotAddrW'(result_ch)),
      .wdata(SlotWidth'(write_data_q)),
      .rdata(result_rdata)
  );

  assign result = search_result_t'(result_rdata[ResultBits-1:0]);

endmodule
