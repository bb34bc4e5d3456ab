module rb_sync_search_score
  import rb_pkg::*;
  import rb_sync_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       code_we,
    input  logic [     SEC_WORD_W-1:0] code_word,
    input  logic [    CODE_WORD_W-1:0] code_data,
    input  logic                       window_we,
    input  logic [    SEC_WIN_MAX-1:0] window_data,
    input  logic                       start,
    input  logic                       abort,
    input  logic [      SEC_IDX_W-1:0] first,
    input  logic [      SEC_IDX_W-1:0] base,
    input  logic [      SEC_LEN_W-1:0] len,
    input  logic [SEC_WIN_COUNT_W-1:0] window,
    input  logic                       magnitude,
    input  logic [     SYNC_TOL_W-1:0] tolerance,
    output logic                       done,
    output logic                       lock,
    output logic [      SEC_IDX_W-1:0] hypothesis,
    output logic [    SEC_SCORE_W-1:0] best,
    output logic [    SEC_SCORE_W-1:0] second
);

  localparam int Groups = SEC_WIN_MAX / SEC_WIN_UNIT;
  localparam int GroupCountW = $clog2(SEC_WIN_UNIT) + 1;
  localparam int Quarters = 4;
  localparam int QuarterCountW = GroupCountW + 2;
  localparam int ChipCountW = SEC_LEN_W;
  localparam int LowSelectW = 5;
  localparam int LowGroups = SEC_BITS >> LowSelectW;
  localparam int HighSelectW = SEC_IDX_W - LowSelectW;
  localparam int ProductW = SEC_WIN_COUNT_W + SYNC_TOL_W;
  localparam int GroupW = $clog2(Groups) + 1;

  typedef struct packed {
    logic hyp;
    logic first;
    logic last;
  } chip_tag_t;

  // code and window
  logic [SEC_BITS-1:0] code_q;
  logic [SEC_WIN_MAX-1:0] received_q;

  always_ff @(posedge clk) begin
    if (code_we) code_q[code_word*CODE_WORD_W+:CODE_WORD_W] <= code_data;
  end

  // settings of the search
  logic [ ChipCountW-1:0] window_last_q;
  logic [ ChipCountW-1:0] chip_last_q;
  logic [  SEC_IDX_W-1:0] len_last_q;
  logic [     Groups-1:0] group_on_q;
  logic [     Groups-1:0] group_top_q;
  logic [   ProductW-1:0] product_q;
  logic [SEC_SCORE_W-1:0] window_q;
  logic [SEC_SCORE_W-1:0] threshold_q;

  always_ff @(posedge clk) begin
    if (start) begin
      logic [GroupW-1:0] groups;
      logic [ChipCountW-1:0] period;

      // a length of 0 runs as 1, so that even a malformed request ends
      groups = GroupW'(window >> $clog2(SEC_WIN_UNIT));
      period = len == '0 ? ChipCountW'(1) : ChipCountW'(len);
      window_last_q <= ChipCountW'(window) - ChipCountW'(1);
      chip_last_q <= ChipCountW'(window) + period - ChipCountW'(2);
      len_last_q <= SEC_IDX_W'(period - ChipCountW'(1));
      for (int group = 0; group < Groups; group++) begin
        group_on_q[group]  <= GroupW'(group) < groups;
        group_top_q[group] <= GroupW'(group + 1) == groups;
      end
      window_q  <= SEC_SCORE_W'(window);
      product_q <= ProductW'(window) * ProductW'(tolerance);
    end
    threshold_q <= window_q - SEC_SCORE_W'(product_q >> 8);
  end

  // chip issue, one code index a cycle modulo the length
  logic                  issuing_q;
  logic [ChipCountW-1:0] chip_count_q;
  logic [ SEC_IDX_W-1:0] pointer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) issuing_q <= 1'b0;
    else if (abort) issuing_q <= 1'b0;
    else if (start) issuing_q <= 1'b1;
    else if (issuing_q && chip_count_q == chip_last_q) issuing_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      chip_count_q <= '0;
      pointer_q <= first;
    end else if (issuing_q) begin
      chip_count_q <= chip_count_q + ChipCountW'(1);
      pointer_q <= pointer_q == len_last_q ? '0 : pointer_q + SEC_IDX_W'(1);
    end
  end

  // bit address
  logic                      address_valid_q;
  chip_tag_t                 address_tag_q;
  logic      [SEC_IDX_W-1:0] address_q;

  always_ff @(posedge clk) begin
    if (!rst_n) address_valid_q <= 1'b0;
    else address_valid_q <= issuing_q && !abort;
  end

  always_ff @(posedge clk) begin
    address_q <= base + pointer_q;
    address_tag_q.hyp <= chip_count_q >= window_last_q;
    address_tag_q.first <= chip_count_q == window_last_q;
    address_tag_q.last <= chip_count_q == chip_last_q;
  end

  // chip select, the low five address bits first
  logic                        low_valid_q;
  chip_tag_t                   low_tag_q;
  logic      [  LowGroups-1:0] low_bits_q;
  logic      [HighSelectW-1:0] high_select_q;

  always_ff @(posedge clk) begin
    if (!rst_n) low_valid_q <= 1'b0;
    else low_valid_q <= address_valid_q && !abort;
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < LowGroups; group++) begin
      low_bits_q[group] <= code_q[{HighSelectW'(group), address_q[LowSelectW-1:0]}];
    end
    high_select_q <= address_q[SEC_IDX_W-1:LowSelectW];
    low_tag_q <= address_tag_q;
  end

  logic      chip_valid_q;
  chip_tag_t chip_tag_q;
  logic      chip_q;

  always_ff @(posedge clk) begin
    if (!rst_n) chip_valid_q <= 1'b0;
    else chip_valid_q <= low_valid_q && !abort;
  end

  always_ff @(posedge clk) begin
    chip_q <= low_bits_q[high_select_q];
    chip_tag_q <= low_tag_q;
  end

  // predicted chips, the newest entering at bit W - 1
  logic [SEC_WIN_MAX-1:0] predicted_q;
  logic                   predicted_valid_q;
  logic                   predicted_first_q;
  logic                   predicted_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) predicted_valid_q <= 1'b0;
    else predicted_valid_q <= chip_valid_q && chip_tag_q.hyp && !abort;
  end

  always_ff @(posedge clk) begin
    if (chip_valid_q) begin
      for (int bit_index = 0; bit_index < SEC_WIN_MAX - 1; bit_index++) begin
        if (bit_index % SEC_WIN_UNIT == SEC_WIN_UNIT - 1 && group_top_q[bit_index/SEC_WIN_UNIT]) begin
          predicted_q[bit_index] <= chip_q;
        end else begin
          predicted_q[bit_index] <= predicted_q[bit_index+1];
        end
      end
      predicted_q[SEC_WIN_MAX-1] <= chip_q;
    end
    predicted_first_q <= chip_tag_q.first;
    predicted_last_q  <= chip_tag_q.last;
  end

  // agreements and their count in sixteen groups
  logic [SEC_WIN_MAX-1:0] window_mask;
  logic [GroupCountW-1:0] group_count_q [Groups];
  logic                   group_valid_q;
  logic                   group_first_q;
  logic                   group_last_q;

  always_comb begin
    for (int bit_index = 0; bit_index < SEC_WIN_MAX; bit_index++) begin
      window_mask[bit_index] = group_on_q[bit_index/SEC_WIN_UNIT];
    end
    if (magnitude) window_mask[0] = 1'b0;
  end

  function automatic logic [GroupCountW-1:0] count_group(input logic [SEC_WIN_UNIT-1:0] bits);
    logic [1:0] pairs [8];
    logic [2:0] fours [4];
    logic [3:0] eights[2];
    for (int index = 0; index < 8; index++) begin
      pairs[index] = 2'(bits[2*index]) + 2'(bits[2*index+1]);
    end
    for (int index = 0; index < 4; index++) begin
      fours[index] = 3'(pairs[2*index]) + 3'(pairs[2*index+1]);
    end
    for (int index = 0; index < 2; index++) begin
      eights[index] = 4'(fours[2*index]) + 4'(fours[2*index+1]);
    end
    return GroupCountW'(eights[0]) + GroupCountW'(eights[1]);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) group_valid_q <= 1'b0;
    else group_valid_q <= predicted_valid_q && !abort;
  end

  // The window register turns into the received signs at hypothesis 0, whose
  // predicted chips are the ones the lane wiped, so its mismatches are the signs.
  always_ff @(posedge clk) begin
    logic [SEC_WIN_MAX-1:0] mismatch;
    logic [SEC_WIN_MAX-1:0] agree;

    mismatch = predicted_first_q ? received_q : received_q ^ predicted_q;
    if (window_we) received_q <= window_data;
    else if (predicted_valid_q && predicted_first_q) received_q <= received_q ^ predicted_q;
    if (magnitude) agree = ~(mismatch ^{mismatch[SEC_WIN_MAX-2:0], 1'b0}) & window_mask;
    else agree = ~mismatch & window_mask;
    for (int group = 0; group < Groups; group++) begin
      group_count_q[group] <= count_group(agree[group*SEC_WIN_UNIT+:SEC_WIN_UNIT]);
    end
    group_first_q <= predicted_first_q;
    group_last_q  <= predicted_last_q;
  end

  logic [QuarterCountW-1:0] quarter_count_q [Quarters];
  logic                     quarter_valid_q;
  logic                     quarter_first_q;
  logic                     quarter_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) quarter_valid_q <= 1'b0;
    else quarter_valid_q <= group_valid_q && !abort;
  end

  always_ff @(posedge clk) begin
    for (int quarter = 0; quarter < Quarters; quarter++) begin
      quarter_count_q[quarter] <=
          (QuarterCountW'(group_count_q[4*quarter]) + QuarterCountW'(group_count_q[4*quarter+1])) +
          (QuarterCountW'(group_count_q[4*quarter+2]) + QuarterCountW'(group_count_q[4*quarter+3]));
    end
    quarter_first_q <= group_first_q;
    quarter_last_q  <= group_last_q;
  end

  logic [SEC_SCORE_W-1:0] score_q;
  logic                   score_valid_q;
  logic                   score_first_q;
  logic                   score_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) score_valid_q <= 1'b0;
    else score_valid_q <= quarter_valid_q && !abort;
  end

  always_ff @(posedge clk) begin
    score_q <= (SEC_SCORE_W'(quarter_count_q[0]) + SEC_SCORE_W'(quarter_count_q[1])) +
        (SEC_SCORE_W'(quarter_count_q[2]) + SEC_SCORE_W'(quarter_count_q[3]));
    score_first_q <= quarter_first_q;
    score_last_q <= quarter_last_q;
  end

  // best and second, the smallest hypothesis kept on a tie
  logic [  SEC_IDX_W-1:0] hyp_q;
  logic [  SEC_IDX_W-1:0] best_hyp_q;
  logic [SEC_SCORE_W-1:0] best_q;
  logic [SEC_SCORE_W-1:0] second_q;
  logic                   tracked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tracked_q <= 1'b0;
    else tracked_q <= score_valid_q && score_last_q && !abort;
  end

  always_ff @(posedge clk) begin
    if (score_valid_q) begin
      if (score_first_q) begin
        best_q <= score_q;
        second_q <= '0;
        best_hyp_q <= '0;
        hyp_q <= SEC_IDX_W'(1);
      end else begin
        if (score_q > best_q) begin
          best_q <= score_q;
          second_q <= best_q;
          best_hyp_q <= hyp_q;
        end else if (score_q > second_q) begin
          second_q <= score_q;
        end
        hyp_q <= hyp_q + SEC_IDX_W'(1);
      end
    end
  end

  // lock decision
  logic done_q;
  logic lock_q;

  always_ff @(posedge clk) begin
    if (!rst_n) done_q <= 1'b0;
    else done_q <= tracked_q && !abort;
  end

  always_ff @(posedge clk) begin
    lock_q <= best_q >= threshold_q && second_q < threshold_q;
  end

  assign done = done_q;
  assign lock = lock_q;
  assign hypothesis = best_hyp_q;
  assign best = best_q;
  assign second = second_q;

endmodule
