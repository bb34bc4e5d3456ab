module rb_dec_gf
  import rb_pkg::*;
  import rb_dec_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // codeword start and end
    input  logic                            start_valid,
    output logic                            start_ready,
    // verilator lint_off UNUSEDSIGNAL
    // the convolutional fields and the unused high bits of the sizes
    input  dec_code_t                       start_code,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [ DEC_BUF_ADDR_W-1:0] start_base,
    output logic                            done_valid,
    output logic                            done_syndrome_zero,
    output logic      [    LDPC_ITER_W-1:0] done_iterations,
    // job buffer
    output logic                            buf_rd_en,
    output logic      [ DEC_BUF_ADDR_W-4:0] buf_rd_addr,
    input  logic      [               31:0] buf_rd_data,
    // decoded bits
    output logic                            bit_valid,
    output logic      [DEC_PART_BITS_W-1:0] bit_addr,
    output logic                            bit_value,
    // code memory read port
    output logic                            code_want,
    output logic                            code_read,
    output logic      [DEC_CODE_ADDR_W-2:0] code_word,
    input  logic      [               35:0] code_data,
    input  logic                            code_stall
);

  localparam int unsigned EntryWidth = 18;
  localparam int unsigned LastBit = LDPC_COL_W;
  localparam int unsigned CoefBit = LDPC_COL_W + 1;
  localparam int unsigned CodeWordWidth = DEC_CODE_ADDR_W - 1;
  localparam int unsigned PositionWidth = $clog2(GF_DEGREE_MAX);
  localparam int unsigned SlotWidth = 8;
  localparam int unsigned RamWidth = GF_SIZE * SlotWidth;
  localparam int unsigned PosteriorDepth = 1 << GF_COL_W;
  localparam int unsigned MessageDepth = GF_ENTRIES_MAX;
  localparam int unsigned InfoWidth = $clog2(GF_INFO_MAX + 1);
  localparam int unsigned SymbolWidth = $clog2(GF_INFO_MAX);
  localparam int unsigned BitWidth = $clog2(GF_BITS);

  typedef logic [GF_SIZE-1:0][GF_BITS-1:0] log_table_t;

  typedef enum logic [2:0] {
    GF_IDLE,
    GF_LOAD,
    GF_ROWS,
    GF_SYNDROME,
    GF_DECIDE,
    GF_OUTPUT,
    GF_DONE
  } gf_state_t;

  // log of each coefficient, wired into the rotation amounts
  function automatic log_table_t build_log_table();
    log_table_t table_value;
    gf_elem_t   power;
    table_value = '0;
    power = gf_elem_t'(1);
    for (int k = 0; k < GF_ORDER; k++) begin
      table_value[power] = GF_BITS'(k);
      power = gf_mul(power, gf_elem_t'(2));
    end
    return table_value;
  endfunction

  localparam log_table_t LogTable = build_log_table();

  function automatic logic [RamWidth-1:0] to_word(gf_vector_t vector);
    logic [RamWidth-1:0] word;
    word = '0;
    for (int element = 0; element < GF_SIZE; element++) begin
      word[SlotWidth*element+:GF_VALUE_W] = vector[element];
    end
    return word;
  endfunction

  function automatic gf_vector_t from_word(logic [RamWidth-1:0] word);
    gf_vector_t vector;
    for (int element = 0; element < GF_SIZE; element++) begin
      vector[element] = word[SlotWidth*element+:GF_VALUE_W];
    end
    return vector;
  endfunction

  gf_state_t                       state_q;
  logic                            start_take;

  // codeword settings, sizes clipped to the specification's limits so that a faulty slot still ends
  logic      [       GF_COL_W-1:0] columns;
  logic      [       GF_ROW_W-1:0] rows;
  logic      [       GF_COL_W-1:0] columns_q;
  logic      [       GF_ROW_W-1:0] row_end_q;
  logic      [DEC_CODE_ADDR_W-1:0] base_q;
  logic      [    LDPC_ITER_W-1:0] limit_q;
  logic      [      InfoWidth-1:0] info_q;

  assign columns = start_code.size.columns > LDPC_COL_W'(GF_COLS_MAX) ? GF_COL_W'(GF_COLS_MAX) :
      start_code.size.columns[GF_COL_W-1:0];
  assign rows = start_code.size.rows > LDPC_ROW_W'(GF_ROWS_MAX) ? GF_ROW_W'(GF_ROWS_MAX) :
      start_code.size.rows == '0 ? GF_ROW_W'(1) : start_code.size.rows[GF_ROW_W-1:0];

  assign start_ready = rst_n && state_q == GF_IDLE;
  assign start_take = start_valid && start_ready;

  always_ff @(posedge clk) begin
    if (start_take) begin
      columns_q <= columns;
      row_end_q <= rows - 1'b1;
      base_q    <= start_code.list.base;
      limit_q   <= start_code.list.iter_limit;
    end
  end

  // k = n - m, at most the record's bits
  always_ff @(posedge clk) begin
    if (state_q == GF_LOAD) begin
      if (GF_COL_W'(row_end_q) >= columns_q) begin
        info_q <= '0;
      end else if (columns_q - GF_COL_W'(row_end_q) > GF_COL_W'(GF_INFO_MAX + 1)) begin
        info_q <= InfoWidth'(GF_INFO_MAX);
      end else begin
        info_q <= InfoWidth'(columns_q - GF_COL_W'(row_end_q) - 1'b1);
      end
    end
  end

  // state shared by the passes
  logic [    LDPC_ITER_W-1:0] iteration_q;
  logic                       first_iteration_q;
  logic [       GF_ROW_W-1:0] row_q;
  logic [DEC_CODE_ADDR_W-1:0] next_row_entry_q;
  logic [DEC_CODE_ADDR_W-1:0] final_entry_q;
  logic                       load_done;
  logic                       row_done;
  logic                       syndrome_done;
  logic                       syndrome_zero;
  logic                       decode_end;

  assign decode_end = syndrome_zero || iteration_q >= limit_q;

  // load of the channel costs
  logic                      load_start;
  logic                      load_write;
  logic       [GF_COL_W-1:0] load_column;
  gf_vector_t                load_vector;
  gf_elem_t                  load_hard;

  assign load_start = start_take;

  rb_dec_gf_load u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (load_start),
      .start_base   (start_base),
      .start_columns(columns),
      .buf_rd_en    (buf_rd_en),
      .buf_rd_addr  (buf_rd_addr),
      .buf_rd_data  (buf_rd_data),
      .write_valid  (load_write),
      .write_column (load_column),
      .write_vector (load_vector),
      .write_hard   (load_hard),
      .done         (load_done)
  );

  // entry fetch of the read pass
  logic                       fetch_active_q;
  logic                       fetch_want;
  logic                       fetch_read;
  logic [DEC_CODE_ADDR_W-1:0] fetch_entry_q;
  logic [  PositionWidth-1:0] fetch_position_q;
  logic                       row_closed_q;
  logic                       row_start;
  logic [DEC_CODE_ADDR_W-1:0] row_start_entry;

  // a stalled cycle neither asks nor reads, so code_want and code_read are always equal
  assign fetch_want = fetch_active_q && !code_stall;
  assign fetch_read = fetch_want;

  always_ff @(posedge clk) begin
    if (row_start) begin
      fetch_entry_q    <= row_start_entry;
      fetch_position_q <= '0;
    end else if (fetch_read) begin
      fetch_entry_q    <= fetch_entry_q + 1'b1;
      fetch_position_q <= fetch_position_q + 1'b1;
    end
  end

  // code memory, shared with the syndrome pass
  logic                     syndrome_want;
  logic                     syndrome_read;
  logic [CodeWordWidth-1:0] syndrome_word;

  assign code_want = fetch_want || syndrome_want;
  assign code_read = fetch_read || syndrome_read;
  assign code_word = fetch_active_q ? fetch_entry_q[DEC_CODE_ADDR_W-1:1] : syndrome_word;

  // entry decode
  logic                       f1_valid_q;
  logic [DEC_CODE_ADDR_W-1:0] f1_entry_q;
  logic [  PositionWidth-1:0] f1_position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= fetch_read;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_read) begin
      f1_entry_q    <= fetch_entry_q;
      f1_position_q <= fetch_position_q;
    end
  end

  // the fetch runs ahead of the row's end, and the entries read past it are dropped
  logic [EntryWidth-1:0] entry;
  logic                  a_live;
  logic                  a_last;

  assign entry  = f1_entry_q[0] ? code_data[EntryWidth+:EntryWidth] : code_data[0+:EntryWidth];
  assign a_live = f1_valid_q && !row_closed_q;
  assign a_last = entry[LastBit] || &f1_position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_active_q <= 1'b0;
      row_closed_q   <= 1'b0;
    end else if (row_start) begin
      fetch_active_q <= 1'b1;
      row_closed_q   <= 1'b0;
    end else if (a_live && a_last) begin
      fetch_active_q <= 1'b0;
      row_closed_q   <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (a_live && a_last) begin
      next_row_entry_q <= f1_entry_q + 1'b1;
      final_entry_q    <= f1_entry_q;
    end
  end

  // posterior and message reads
  logic                     a_valid_q;
  logic                     a_last_q;
  logic [     GF_COL_W-1:0] a_column_q;
  logic [      GF_BITS-1:0] a_shift_q;
  logic [PositionWidth-1:0] a_position_q;
  logic [   GF_ENTRY_W-1:0] a_message_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= a_live;
    end
  end

  always_ff @(posedge clk) begin
    if (a_live) begin
      a_last_q     <= a_last;
      a_column_q   <= entry[GF_COL_W-1:0];
      a_shift_q    <= LogTable[entry[CoefBit+:GF_BITS]];
      a_position_q <= f1_position_q;
      a_message_q  <= GF_ENTRY_W'(f1_entry_q - base_q);
    end
  end

  logic                     b_valid_q;
  logic                     b_last_q;
  logic [     GF_COL_W-1:0] b_column_q;
  logic [      GF_BITS-1:0] b_shift_q;
  logic [PositionWidth-1:0] b_position_q;
  logic [   GF_ENTRY_W-1:0] b_message_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_last_q     <= a_last_q;
      b_column_q   <= a_column_q;
      b_shift_q    <= a_shift_q;
      b_position_q <= a_position_q;
      b_message_q  <= a_message_q;
    end
  end

  // row pass datapath
  logic                        message_write;
  logic       [GF_ENTRY_W-1:0] message_index;
  gf_vector_t                  message_value;
  logic                        update_write;
  logic       [  GF_COL_W-1:0] update_column;
  gf_vector_t                  update_value;
  gf_elem_t                    update_hard;
  logic       [  RamWidth-1:0] p_rdata;
  logic       [  RamWidth-1:0] m_rdata;

  rb_dec_gf_row u_row (
      .clk             (clk),
      .rst_n           (rst_n),
      .entry_valid     (b_valid_q),
      .entry_last      (b_last_q),
      .entry_position  (b_position_q),
      .entry_column    (b_column_q),
      .entry_shift     (b_shift_q),
      .entry_message   (b_message_q),
      .first_iteration (first_iteration_q),
      .posterior       (from_word(p_rdata)),
      .message         (from_word(m_rdata)),
      .message_write   (message_write),
      .message_index   (message_index),
      .message_value   (message_value),
      .posterior_write (update_write),
      .posterior_column(update_column),
      .posterior_value (update_value),
      .posterior_hard  (update_hard),
      .row_done        (row_done)
  );

  // posterior memory: the load writes, the read pass reads, the write pass writes
  logic                      p_en;
  logic                      p_we;
  logic       [GF_COL_W-1:0] p_addr;
  gf_vector_t                p_wdata;

  always_comb begin
    p_en    = load_write || a_valid_q || update_write;
    p_we    = load_write || update_write;
    p_addr  = a_column_q;
    p_wdata = update_value;
    if (load_write) begin
      p_addr  = load_column;
      p_wdata = load_vector;
    end else if (update_write) begin
      p_addr = update_column;
    end
  end

  rb_ram_sp #(
      .DEPTH(PosteriorDepth),
      .WIDTH(RamWidth)
  ) u_posterior_ram (
      .clk  (clk),
      .en   (p_en),
      .we   (p_we),
      .addr (p_addr),
      .wdata(to_word(p_wdata)),
      .rdata(p_rdata)
  );

  // message memory, one entry a word from entry base, never cleared because the first
  // iteration reads every message as zero
  logic                  m_en;
  logic [GF_ENTRY_W-1:0] m_addr;

  assign m_en   = a_valid_q || message_write;
  assign m_addr = message_write ? message_index : a_message_q;

  rb_ram_sp #(
      .DEPTH(MessageDepth),
      .WIDTH(RamWidth)
  ) u_message_ram (
      .clk  (clk),
      .en   (m_en),
      .we   (message_write),
      .addr (m_addr),
      .wdata(to_word(message_value)),
      .rdata(m_rdata)
  );

  // hard decisions, written with every posterior
  logic     [GF_COLS_MAX-1:0][GF_BITS-1:0] hard_q;
  logic                                    hard_write;
  logic     [   GF_COL_W-1:0]              hard_column;
  gf_elem_t                                hard_value;

  assign hard_write  = load_write || update_write;
  assign hard_column = load_write ? load_column : update_column;
  assign hard_value  = load_write ? load_hard : update_hard;

  always_ff @(posedge clk) begin
    if (hard_write && hard_column < GF_COL_W'(GF_COLS_MAX)) begin
      hard_q[hard_column] <= hard_value;
    end
  end

  // syndrome of the hard decisions
  logic syndrome_start;

  rb_dec_gf_syndrome u_syndrome (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (syndrome_start),
      .first_entry(base_q),
      .final_entry(final_entry_q),
      .hard       (hard_q),
      .code_want  (syndrome_want),
      .code_read  (syndrome_read),
      .code_word  (syndrome_word),
      .code_data  (code_data),
      .code_stall (code_stall),
      .done       (syndrome_done),
      .zero       (syndrome_zero)
  );

  // sequence
  logic [SymbolWidth-1:0] output_symbol_q;
  logic [   BitWidth-1:0] output_bit_q;
  logic                   output_last;

  assign output_last = InfoWidth'(output_symbol_q) == info_q - 1'b1 &&
      output_bit_q == BitWidth'(GF_BITS - 1);

  // the next row starts after the last posterior write of this one, so its reads always find
  // the values that the row before wrote
  always_comb begin
    row_start = 1'b0;
    row_start_entry = next_row_entry_q;
    syndrome_start = 1'b0;
    if (load_done) begin
      row_start = 1'b1;
      row_start_entry = base_q;
    end else if (state_q == GF_DECIDE && !decode_end) begin
      row_start = 1'b1;
      row_start_entry = base_q;
    end else if (row_done) begin
      row_start = row_q != row_end_q;
      syndrome_start = row_q == row_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= GF_IDLE;
    end else begin
      unique case (state_q)
        GF_IDLE: if (start_take) state_q <= GF_LOAD;
        GF_LOAD: if (load_done) state_q <= GF_ROWS;
        GF_ROWS: if (syndrome_start) state_q <= GF_SYNDROME;
        GF_SYNDROME: if (syndrome_done) state_q <= GF_DECIDE;
        GF_DECIDE: begin
          if (!decode_end) begin
            state_q <= GF_ROWS;
          end else if (info_q == '0) begin
            state_q <= GF_DONE;
          end else begin
            state_q <= GF_OUTPUT;
          end
        end
        GF_OUTPUT: if (output_last) state_q <= GF_DONE;
        GF_DONE: state_q <= GF_IDLE;
        default: state_q <= GF_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iteration_q       <= '0;
      first_iteration_q <= 1'b0;
      row_q             <= '0;
    end else if (state_q == GF_LOAD) begin
      iteration_q       <= LDPC_ITER_W'(1);
      first_iteration_q <= 1'b1;
      row_q             <= '0;
    end else if (state_q == GF_DECIDE) begin
      iteration_q       <= iteration_q + 1'b1;
      first_iteration_q <= 1'b0;
      row_q             <= '0;
    end else if (row_done) begin
      row_q <= row_q + 1'b1;
    end
  end

  // bits 6j to 6j + 5 of symbol j, its bit 5 first
  logic [DEC_PART_BITS_W-1:0] output_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_symbol_q <= '0;
      output_bit_q    <= '0;
      output_addr_q   <= '0;
    end else if (state_q == GF_DECIDE) begin
      output_symbol_q <= '0;
      output_bit_q    <= '0;
      output_addr_q   <= '0;
    end else if (state_q == GF_OUTPUT) begin
      output_addr_q <= output_addr_q + 1'b1;
      if (output_bit_q == BitWidth'(GF_BITS - 1)) begin
        output_symbol_q <= output_symbol_q + 1'b1;
        output_bit_q    <= '0;
      end else begin
        output_bit_q <= output_bit_q + 1'b1;
      end
    end
  end

  // results
  logic                           bit_valid_q;
  logic     [DEC_PART_BITS_W-1:0] bit_addr_q;
  logic                           bit_value_q;
  logic                           done_valid_q;
  logic                           done_zero_q;
  logic     [    LDPC_ITER_W-1:0] done_iterations_q;
  gf_elem_t                       output_hard;
  logic     [(1 << BitWidth)-1:0] output_bits;

  // bit 5 of the symbol first, and the codes past bit 0 read 0
  always_comb begin
    output_hard = hard_q[output_symbol_q];
    output_bits = '0;
    for (int index = 0; index < GF_BITS; index++) begin
      output_bits[index] = output_hard[GF_BITS-1-index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit_valid_q  <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      bit_valid_q  <= state_q == GF_OUTPUT;
      done_valid_q <= state_q == GF_DONE;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == GF_OUTPUT) begin
      bit_addr_q  <= output_addr_q;
      bit_value_q <= output_bits[output_bit_q];
    end
    if (state_q == GF_DECIDE && decode_end) begin
      done_zero_q       <= syndrome_zero;
      done_iterations_q <= iteration_q;
    end
  end

  assign bit_valid          = bit_valid_q;
  assign bit_addr           = bit_addr_q;
  assign bit_value          = bit_value_q;
  assign done_valid         = done_valid_q;
  assign done_syndrome_zero = done_zero_q;
  assign done_iterations    = done_iterations_q;

endmodule
