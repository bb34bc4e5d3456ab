module rb_dec_gf_syndrome
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    localparam int unsigned EntryWidth = 18,
    localparam int unsigned WordAddrWidth = DEC_CODE_ADDR_W - 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    start,
    input  logic [DEC_CODE_ADDR_W-1:0]              first_entry,
    input  logic [DEC_CODE_ADDR_W-1:0]              final_entry,
    input  logic [    GF_COLS_MAX-1:0][GF_BITS-1:0] hard,
    // code memory
    output logic                                    code_want,
    output logic                                    code_read,
    output logic [  WordAddrWidth-1:0]              code_word,
    input  logic [   2*EntryWidth-1:0]              code_data,
    input  logic                                    code_stall,
    // result
    output logic                                    done,
    output logic                                    zero
);

  localparam int unsigned LastBit = LDPC_COL_W;
  localparam int unsigned CoefBit = LDPC_COL_W + 1;
  localparam int unsigned PositionWidth = $clog2(GF_DEGREE_MAX);
  localparam int unsigned ColumnSlots = 1 << GF_COL_W;

  // word fetch
  logic                     fetch_active_q;
  logic [WordAddrWidth-1:0] fetch_word_q;
  logic                     fetch_final;

  assign code_want   = fetch_active_q && !code_stall;
  assign code_read   = code_want;
  assign code_word   = fetch_word_q;
  assign fetch_final = fetch_word_q == final_entry[DEC_CODE_ADDR_W-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_active_q <= 1'b0;
    end else if (start) begin
      fetch_active_q <= 1'b1;
    end else if (code_read && fetch_final) begin
      fetch_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fetch_word_q <= first_entry[DEC_CODE_ADDR_W-1:1];
    end else if (code_read) begin
      fetch_word_q <= fetch_word_q + 1'b1;
    end
  end

  // entries of the word and the row ends, cut at the row length limit as in the row pass
  logic                     word_valid_q;
  logic                     word_first_q;
  logic                     word_final_q;
  logic [PositionWidth-1:0] position_q;
  logic [              1:0] used;
  logic [              1:0] ends;
  logic [PositionWidth-1:0] position_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= code_read;
    end
  end

  always_ff @(posedge clk) begin
    if (code_read) begin
      word_first_q <= fetch_word_q == first_entry[DEC_CODE_ADDR_W-1:1];
      word_final_q <= fetch_final;
    end
  end

  always_comb begin
    used[0] = !(word_first_q && first_entry[0]);
    used[1] = !(word_final_q && !final_entry[0]);
    position_next = position_q;
    for (int half = 0; half < 2; half++) begin
      ends[half] = code_data[EntryWidth*half+LastBit] || &position_next ||
          (word_final_q && final_entry[0] == 1'(half));
      if (used[half]) begin
        position_next = ends[half] ? '0 : position_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (start) begin
      position_q <= '0;
    end else if (word_valid_q) begin
      position_q <= position_next;
    end
  end

  // columns and coefficients
  logic                    pick_valid_q;
  logic                    pick_final_q;
  logic     [         1:0] pick_used_q;
  logic     [         1:0] pick_ends_q;
  logic     [GF_COL_W-1:0] pick_column_q[2];
  gf_elem_t                pick_coef_q  [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= word_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_q) begin
      pick_final_q <= word_final_q;
      pick_used_q  <= used;
      pick_ends_q  <= ends;
      for (int half = 0; half < 2; half++) begin
        pick_column_q[half] <= code_data[EntryWidth*half+:GF_COL_W];
        pick_coef_q[half]   <= code_data[EntryWidth*half+CoefBit+:GF_BITS];
      end
    end
  end

  // hard decisions of the two columns, 0 past the last column
  logic [ColumnSlots-1:0][GF_BITS-1:0] hard_padded;

  assign hard_padded = {{((ColumnSlots - GF_COLS_MAX) * GF_BITS) {1'b0}}, hard};

  logic           check_valid_q;
  logic           check_final_q;
  logic     [1:0] check_used_q;
  logic     [1:0] check_ends_q;
  gf_elem_t       check_hard_q  [2];
  gf_elem_t       check_coef_q  [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= pick_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid_q) begin
      check_final_q <= pick_final_q;
      check_used_q  <= pick_used_q;
      check_ends_q  <= pick_ends_q;
      for (int half = 0; half < 2; half++) begin
        check_hard_q[half] <= hard_padded[pick_column_q[half]];
        check_coef_q[half] <= pick_coef_q[half];
      end
    end
  end

  // row sums in the field
  gf_elem_t sum_q;
  logic     failed_q;
  logic     done_q;
  gf_elem_t sum_next;
  logic     failed_next;

  always_comb begin
    sum_next    = sum_q;
    failed_next = failed_q;
    for (int half = 0; half < 2; half++) begin
      if (check_used_q[half]) begin
        sum_next = sum_next ^ gf_mul(check_coef_q[half], check_hard_q[half]);
        if (check_ends_q[half]) begin
          failed_next = failed_next || sum_next != '0;
          sum_next    = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q    <= '0;
      failed_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (start) begin
      sum_q    <= '0;
      failed_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      done_q <= check_valid_q && check_final_q;
      if (check_valid_q) begin
        sum_q    <= sum_next;
        failed_q <= failed_next;
      end
    end
  end

  assign done = done_q;
  assign zero = !failed_q;

endmodule
