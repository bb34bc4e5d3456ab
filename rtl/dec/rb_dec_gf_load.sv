module rb_dec_gf_load
  import rb_pkg::*;
  import rb_dec_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic       [DEC_BUF_ADDR_W-1:0] start_base,
    input  logic       [      GF_COL_W-1:0] start_columns,
    // job buffer
    output logic                            buf_rd_en,
    output logic       [DEC_BUF_ADDR_W-4:0] buf_rd_addr,
    input  logic       [              31:0] buf_rd_data,
    // channel costs, one column a cycle
    output logic                            write_valid,
    output logic       [      GF_COL_W-1:0] write_column,
    output gf_vector_t                      write_vector,
    output gf_elem_t                        write_hard,
    output logic                            done
);

  localparam int unsigned WordValues = 8;
  localparam int unsigned SlotWidth = $clog2(WordValues);
  localparam int unsigned WindowValues = 2 * WordValues;
  localparam int unsigned CountWidth = $clog2(WindowValues + 1);
  localparam int unsigned SymbolValues = GF_BITS;
  localparam int unsigned SymbolWidth = SymbolValues * DEC_SOFT_W;
  localparam int unsigned WordWidth = WordValues * DEC_SOFT_W;
  localparam int unsigned WindowWidth = WindowValues * DEC_SOFT_W;
  localparam int unsigned WordAddrWidth = DEC_BUF_ADDR_W - SlotWidth;
  localparam int unsigned ValueCountWidth = DEC_BUF_ADDR_W;
  localparam int unsigned HalfValues = SymbolValues / 2;
  localparam int unsigned HalfSumWidth = 5;
  localparam int unsigned HalfPatterns = 1 << HalfValues;
  localparam int unsigned ReadRoom = WindowValues - 2;
  localparam logic [GF_COL_W-1:0] LastColumn = '1;

  // every posterior word once, with zero costs past column n - 1
  logic                active_q;
  logic [GF_COL_W-1:0] column_q;
  logic [GF_COL_W-1:0] columns_q;
  logic                in_range_q;
  logic                symbol_ready_q;
  logic                take;
  logic                advance;

  // the column compare is registered, as it feeds the read enable of the job buffer
  assign take    = active_q && in_range_q && symbol_ready_q;
  assign advance = active_q && (!in_range_q || symbol_ready_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (advance && column_q == LastColumn) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      column_q   <= '0;
      columns_q  <= start_columns;
      in_range_q <= start_columns != '0;
    end else if (advance) begin
      column_q   <= column_q + 1'b1;
      in_range_q <= (GF_COL_W + 1)'(column_q) + 1'b1 < (GF_COL_W + 1)'(columns_q);
    end
  end

  // buffer words, read ahead into a window of sixteen values
  logic [  WordAddrWidth-1:0] word_q;
  logic [  WordAddrWidth-1:0] words_left_q;
  logic [      SlotWidth-1:0] skip_q;
  logic                       first_word_q;
  logic                       pending_q;
  logic                       pending_first_q;
  logic [     CountWidth-1:0] pending_count_q;
  logic                       room_kept_q;
  logic                       room_taken_q;
  logic [     CountWidth-1:0] word_count;
  logic [     CountWidth-1:0] room_next;
  logic [    WindowWidth-1:0] window_q;
  logic [     CountWidth-1:0] count_q;
  logic [     CountWidth-1:0] count_taken_q;
  logic [ValueCountWidth-1:0] values_needed;
  logic [     CountWidth-1:0] first_count;
  logic [     CountWidth-1:0] kept;
  logic [      WordWidth-1:0] incoming;
  logic [    WindowWidth-1:0] window_kept;
  logic [    WindowWidth-1:0] window_taken;
  logic [    WindowWidth-1:0] window_next;
  logic [     CountWidth-1:0] count_next;
  logic                       read;

  assign values_needed = ValueCountWidth'(start_base[SlotWidth-1:0]) +
      ValueCountWidth'(start_columns) * ValueCountWidth'(SymbolValues) +
      ValueCountWidth'(WordValues - 1);

  assign first_count = CountWidth'(WordValues) - CountWidth'(skip_q);

  // the landing word goes above the values held
  function automatic logic [WindowWidth-1:0] land(
      logic [WindowWidth-1:0] window, logic [WordWidth-1:0] word, logic [CountWidth-1:0] held);
    logic [WindowWidth-1:0] landed;
    logic [WindowWidth-1:0] result;
    landed = WindowWidth'(word) << (DEC_SOFT_W * held);
    result = window;
    for (int value = 0; value < WindowValues; value++) begin
      if (CountWidth'(value) >= held) begin
        result[DEC_SOFT_W*value+:DEC_SOFT_W] = landed[DEC_SOFT_W*value+:DEC_SOFT_W];
      end
    end
    return result;
  endfunction

  // both outcomes of the column take are formed from registers and chosen last, to keep the
  // take off the shifters
  always_comb begin
    kept = take ? count_taken_q : count_q;
    incoming = pending_first_q ? buf_rd_data >> (DEC_SOFT_W * skip_q) : buf_rd_data;
    window_kept = window_q;
    window_taken = window_q >> SymbolWidth;
    count_next = kept;
    if (pending_q) begin
      window_kept  = land(window_kept, incoming, count_q);
      window_taken = land(window_taken, incoming, count_taken_q);
      count_next   = kept + pending_count_q;
    end
    window_next = take ? window_taken : window_kept;
  end

  // A word read now lands next cycle, after that cycle's symbol has left whenever six values
  // are there, so up to fourteen values held leave room for it. The room is compared a cycle
  // ahead for both outcomes of the take, because the decision drives the job buffer's enable.
  assign read = words_left_q != '0 && (take ? room_taken_q : room_kept_q);
  assign buf_rd_en = read;
  assign buf_rd_addr = word_q;
  assign word_count = first_word_q ? first_count : CountWidth'(WordValues);
  assign room_next = CountWidth'(ReadRoom) - (read ? word_count : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_left_q   <= '0;
      pending_q      <= 1'b0;
      count_q        <= '0;
      count_taken_q  <= '0;
      symbol_ready_q <= 1'b0;
      room_kept_q    <= 1'b1;
      room_taken_q   <= 1'b0;
    end else if (start) begin
      words_left_q   <= WordAddrWidth'(values_needed >> SlotWidth);
      pending_q      <= 1'b0;
      count_q        <= '0;
      count_taken_q  <= '0;
      symbol_ready_q <= 1'b0;
      room_kept_q    <= 1'b1;
      room_taken_q   <= 1'b0;
    end else begin
      words_left_q <= words_left_q - WordAddrWidth'(read);
      pending_q <= read;
      count_q <= count_next;
      count_taken_q <= count_next - CountWidth'(SymbolValues);
      symbol_ready_q <= count_next >= CountWidth'(SymbolValues);
      room_kept_q <= count_next <= room_next;
      room_taken_q   <= count_next >= CountWidth'(SymbolValues) &&
          count_next - CountWidth'(SymbolValues) <= room_next;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      pending_first_q <= first_word_q;
      pending_count_q <= word_count;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      word_q       <= start_base[DEC_BUF_ADDR_W-1:SlotWidth];
      skip_q       <= start_base[SlotWidth-1:0];
      first_word_q <= 1'b1;
    end else if (read) begin
      word_q       <= word_q + 1'b1;
      first_word_q <= 1'b0;
    end
  end

  // values above the count are left as they are and never used
  always_ff @(posedge clk) begin
    window_q <= window_next;
  end

  // soft values of the symbol
  logic                   soft_valid_q;
  logic [   GF_COL_W-1:0] soft_column_q;
  logic [SymbolWidth-1:0] soft_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_valid_q <= 1'b0;
    end else begin
      soft_valid_q <= advance;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      soft_column_q <= column_q;
      soft_q        <= in_range_q ? window_q[SymbolWidth-1:0] : '0;
    end
  end

  // costs of the three high and the three low bits
  logic [SymbolValues-1:0]                 sign;
  logic [SymbolValues-1:0][DEC_SOFT_W-1:0] magnitude;

  always_comb begin
    for (int value = 0; value < SymbolValues; value++) begin
      sign[value] = soft_q[DEC_SOFT_W*value+DEC_SOFT_W-1];
      magnitude[value] = sign[value] ? -soft_q[DEC_SOFT_W*value+:DEC_SOFT_W] :
          soft_q[DEC_SOFT_W*value+:DEC_SOFT_W];
    end
  end

  // the first value of a half is its top bit
  function automatic logic [HalfSumWidth-1:0] half_cost(
      logic [HalfValues-1:0] pattern, logic [HalfValues-1:0] signs,
      logic [HalfValues-1:0][DEC_SOFT_W-1:0] magnitudes);
    logic [HalfSumWidth-1:0] cost;
    cost = '0;
    for (int unsigned value = 0; value < HalfValues; value++) begin
      if (pattern[HalfValues-1-value] != signs[value]) begin
        cost = cost + HalfSumWidth'(magnitudes[value]);
      end
    end
    return cost;
  endfunction

  logic                                          half_valid_q;
  logic     [    GF_COL_W-1:0]                   half_column_q;
  logic     [HalfPatterns-1:0][HalfSumWidth-1:0] high_q;
  logic     [HalfPatterns-1:0][HalfSumWidth-1:0] low_q;
  gf_elem_t                                      half_hard_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_valid_q <= 1'b0;
    end else begin
      half_valid_q <= soft_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (soft_valid_q) begin
      half_column_q <= soft_column_q;
      for (int pattern = 0; pattern < HalfPatterns; pattern++) begin
        high_q[pattern] <= half_cost(
            HalfValues'(pattern), sign[0+:HalfValues], magnitude[0+:HalfValues]
        );
        low_q[pattern] <= half_cost(
            HalfValues'(pattern), sign[HalfValues+:HalfValues], magnitude[HalfValues+:HalfValues]
        );
      end
      for (int value = 0; value < SymbolValues; value++) begin
        half_hard_q[SymbolValues-1-value] <= sign[value];
      end
    end
  end

  // cost vector
  logic                      out_valid_q;
  logic       [GF_COL_W-1:0] out_column_q;
  gf_vector_t                out_vector_q;
  gf_elem_t                  out_hard_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= half_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (half_valid_q) begin
      out_column_q <= half_column_q;
      out_hard_q   <= half_hard_q;
      for (int element = 0; element < GF_SIZE; element++) begin
        out_vector_q[element] <= GF_VALUE_W'(high_q[element>>HalfValues]) +
            GF_VALUE_W'(low_q[element%HalfPatterns]);
      end
    end
  end

  assign write_valid  = out_valid_q;
  assign write_column = out_column_q;
  assign write_vector = out_vector_q;
  assign write_hard   = out_hard_q;
  assign done         = out_valid_q && out_column_q == LastColumn;

endmodule
