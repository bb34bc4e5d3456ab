module rb_dec_ldpc_syndrome
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    localparam int unsigned EntryWidth = 18,
    localparam int unsigned WordAddrWidth = DEC_CODE_ADDR_W - 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic [DEC_CODE_ADDR_W-1:0] first_entry,
    input  logic [DEC_CODE_ADDR_W-1:0] final_entry,
    input  logic [  LDPC_COLS_MAX-1:0] hard,
    // code memory
    output logic                       code_want,
    output logic                       code_read,
    output logic [  WordAddrWidth-1:0] code_word,
    input  logic [   2*EntryWidth-1:0] code_data,
    input  logic                       code_stall,
    // result
    output logic                       done,
    output logic                       zero
);

  localparam int unsigned LastBit = LDPC_COL_W;

  // word fetch
  logic                     fetch_active_q;
  logic [WordAddrWidth-1:0] fetch_word_q;
  logic                     fetch_final;

  assign code_want   = fetch_active_q;
  assign code_read   = fetch_active_q && !code_stall;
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

  // entries of the word
  logic word_valid_q;
  logic word_first_q;
  logic word_final_q;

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

  logic [1:0] used;
  logic [1:0] ends;

  assign used[0] = !(word_first_q && first_entry[0]);
  assign used[1] = !(word_final_q && !final_entry[0]);
  assign ends[0] = code_data[LastBit] || (word_final_q && !final_entry[0]);
  assign ends[1] = code_data[EntryWidth+LastBit] || word_final_q;

  // hard decisions of the two columns
  logic                  pick_valid_q;
  logic                  pick_final_q;
  logic [           1:0] pick_used_q;
  logic [           1:0] pick_ends_q;
  logic [LDPC_COL_W-1:0] pick_column_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= word_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_q) begin
      pick_final_q     <= word_final_q;
      pick_used_q      <= used;
      pick_ends_q      <= ends;
      pick_column_q[0] <= code_data[0+:LDPC_COL_W];
      pick_column_q[1] <= code_data[EntryWidth+:LDPC_COL_W];
    end
  end

  // a column past the last one reads 0, so a faulty list gives the same result in every build
  logic [(1 << LDPC_COL_W)-1:0] hard_padded;

  assign hard_padded = {{((1 << LDPC_COL_W) - LDPC_COLS_MAX) {1'b0}}, hard};

  logic       check_valid_q;
  logic       check_final_q;
  logic [1:0] check_used_q;
  logic [1:0] check_ends_q;
  logic [1:0] check_hard_q;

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
      end
    end
  end

  // row parity
  logic parity_q;
  logic failed_q;
  logic done_q;
  logic parity_next;
  logic failed_next;

  always_comb begin
    parity_next = parity_q;
    failed_next = failed_q;
    for (int half = 0; half < 2; half++) begin
      if (check_used_q[half]) begin
        parity_next = parity_next ^ check_hard_q[half];
        if (check_ends_q[half]) begin
          failed_next = failed_next || parity_next;
          parity_next = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      failed_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (start) begin
      parity_q <= 1'b0;
      failed_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      done_q <= check_valid_q && check_final_q;
      if (check_valid_q) begin
        parity_q <= parity_next;
        failed_q <= failed_next;
      end
    end
  end

  assign done = done_q;
  assign zero = !failed_q;

endmodule
