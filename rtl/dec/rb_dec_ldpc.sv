module rb_dec_ldpc
  import rb_pkg::*;
  import rb_dec_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // codeword start and end
    input  logic                            start_valid,
    output logic                            start_ready,
    // verilator lint_off UNUSEDSIGNAL
    // the convolutional fields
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
    // code memory reads
    output logic                            code_want,
    output logic                            code_read,
    output logic      [DEC_CODE_ADDR_W-2:0] code_word,
    input  logic      [               35:0] code_data,
    input  logic                            code_stall
);

  localparam int unsigned EntryWidth = 18;
  localparam int unsigned LastBit = LDPC_COL_W;
  localparam int unsigned CodeWordWidth = DEC_CODE_ADDR_W - 1;
  localparam int unsigned PositionWidth = $clog2(LDPC_DEGREE_MAX);
  localparam int unsigned RamWidth = 39;
  localparam int unsigned RamDepth = 2048;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned MessagesPerWord = 4;
  localparam int unsigned SlotWidth = $clog2(MessagesPerWord);
  localparam int unsigned MessageWordWidth = DEC_CODE_ADDR_W - SlotWidth;
  localparam int unsigned SymbolSlotWidth = 3;

  typedef enum logic [2:0] {
    LDPC_IDLE,
    LDPC_LOAD,
    LDPC_READ,
    LDPC_WRITE,
    LDPC_SYNDROME,
    LDPC_DECIDE,
    LDPC_OUTPUT,
    LDPC_DONE
  } ldpc_state_t;

  ldpc_state_t                       state_q;
  logic                              start_take;

  // codeword settings
  logic        [     LDPC_COL_W-1:0] load_end_q;
  logic        [     LDPC_ROW_W-1:0] row_end_q;
  logic        [DEC_CODE_ADDR_W-1:0] base_q;
  logic        [    LDPC_ITER_W-1:0] limit_q;
  logic        [DEC_PART_BITS_W-1:0] output_end_q;

  assign start_ready = rst_n && state_q == LDPC_IDLE;
  assign start_take  = start_valid && start_ready;

  always_ff @(posedge clk) begin
    if (start_take) begin
      load_end_q <= start_code.size.columns - 1'b1;
      row_end_q <= start_code.size.rows - 1'b1;
      base_q <= start_code.list.base;
      limit_q <= start_code.list.iter_limit;
      output_end_q <= DEC_PART_BITS_W'(start_code.size.columns - LDPC_COL_W'(start_code.size.rows) -
                                        1'b1);
    end
  end

  // state shared by the passes
  logic [    LDPC_ITER_W-1:0] iteration_q;
  logic [     LDPC_ROW_W-1:0] row_q;
  logic [DEC_CODE_ADDR_W-1:0] next_row_entry_q;
  logic [DEC_CODE_ADDR_W-1:0] final_entry_q;
  logic                       row_read_done;
  logic                       row_write_done;
  logic                       syndrome_done;
  logic                       syndrome_zero;
  logic                       decode_end;

  assign decode_end = syndrome_zero || iteration_q >= limit_q;

  // code memory
  logic                       fetch_want;
  logic                       fetch_read;
  logic                       syndrome_want;
  logic                       syndrome_read;
  logic [  CodeWordWidth-1:0] syndrome_word;
  logic [DEC_CODE_ADDR_W-1:0] fetch_entry_q;

  assign code_want = fetch_want || syndrome_want;
  assign code_read = fetch_read || syndrome_read;
  assign code_word = fetch_read ? fetch_entry_q[DEC_CODE_ADDR_W-1:1] : syndrome_word;

  // posterior and hard decision memories
  logic                     p_en;
  logic                     p_we;
  logic [ RamAddrWidth-1:0] p_addr;
  logic [     LDPC_L_W-1:0] p_wdata;
  // verilator lint_off UNUSEDSIGNAL
  // the macro's spare bits
  logic [     RamWidth-1:0] p_rdata;
  logic [     RamWidth-1:0] e_rdata;
  // verilator lint_on UNUSEDSIGNAL
  logic [LDPC_COLS_MAX-1:0] hard_q;

  rb_ram_sp #(
      .DEPTH(RamDepth),
      .WIDTH(RamWidth)
  ) u_posterior_ram (
      .clk  (clk),
      .en   (p_en),
      .we   (p_we),
      .addr (p_addr),
      .wdata({(RamWidth - LDPC_L_W)'(0), p_wdata}),
      .rdata(p_rdata)
  );

  // load of the soft values
  logic [     LDPC_COL_W-1:0] load_column_q;
  logic [ DEC_BUF_ADDR_W-1:0] load_symbol_q;
  logic                       load_valid_q;
  logic [     LDPC_COL_W-1:0] load_write_column_q;
  logic [SymbolSlotWidth-1:0] load_slot_q;
  logic [     DEC_SOFT_W-1:0] load_soft;
  logic                       load_issue;
  logic                       load_last;

  assign load_issue  = state_q == LDPC_LOAD;
  assign load_last   = load_column_q == load_end_q;
  assign buf_rd_en   = load_issue;
  assign buf_rd_addr = load_symbol_q[DEC_BUF_ADDR_W-1:SymbolSlotWidth];
  assign load_soft   = buf_rd_data[DEC_SOFT_W*load_slot_q+:DEC_SOFT_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_column_q <= '0;
    end else if (start_take) begin
      load_column_q <= '0;
    end else if (load_issue) begin
      load_column_q <= load_column_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      load_symbol_q <= start_base;
    end else if (load_issue) begin
      load_symbol_q <= load_symbol_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= load_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (load_issue) begin
      load_write_column_q <= load_column_q;
      load_slot_q         <= load_symbol_q[SymbolSlotWidth-1:0];
    end
  end

  // entry fetch of the read pass
  logic                       fetch_active_q;
  logic [  PositionWidth-1:0] fetch_position_q;
  logic                       row_closed_q;
  logic                       first_iteration_q;
  logic                       row_start;
  logic [DEC_CODE_ADDR_W-1:0] row_start_entry;

  assign fetch_want = fetch_active_q;
  assign fetch_read = fetch_active_q && !code_stall;

  always_ff @(posedge clk) begin
    if (row_start) begin
      fetch_entry_q    <= row_start_entry;
      fetch_position_q <= '0;
    end else if (fetch_read) begin
      fetch_entry_q    <= fetch_entry_q + 1'b1;
      fetch_position_q <= fetch_position_q + 1'b1;
    end
  end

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

  // the fetch runs ahead of the last entry of a row, and the entries read past it are dropped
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

  logic                     a_valid_q;
  logic                     a_last_q;
  logic [   LDPC_COL_W-1:0] a_column_q;
  logic [PositionWidth-1:0] a_position_q;
  logic [    SlotWidth-1:0] a_slot_q;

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
      a_column_q   <= entry[LDPC_COL_W-1:0];
      a_position_q <= f1_position_q;
      a_slot_q     <= f1_entry_q[SlotWidth-1:0];
    end
  end

  // message memory, four messages a word in entry order
  logic                                       e_en;
  logic                                       e_we;
  logic        [            RamAddrWidth-1:0] e_addr;
  logic                                       e_flush;
  logic                                       pending_valid_q;
  logic        [        MessageWordWidth-1:0] pending_word_q;
  logic        [MessagesPerWord*LDPC_R_W-1:0] pending_slots_q;
  logic                                       w_valid_q;
  logic        [         DEC_CODE_ADDR_W-1:0] w_entry_q;
  logic signed [                LDPC_R_W-1:0] w_message_q;

  // the memory has no write mask, so the write pass gathers the four messages of a word and
  // writes them once an entry falls in the next word, and a word that holds entries of a later
  // row is written only after that row's read pass has read their old messages
  assign e_flush = pending_valid_q && (w_valid_q ?
      w_entry_q[DEC_CODE_ADDR_W-1:SlotWidth] != pending_word_q : state_q == LDPC_SYNDROME);
  assign e_en = e_flush || a_live;
  assign e_we = e_flush;
  assign e_addr = e_flush ? RamAddrWidth'(pending_word_q) :
      RamAddrWidth'(f1_entry_q[DEC_CODE_ADDR_W-1:SlotWidth]);

  rb_ram_sp #(
      .DEPTH(RamDepth),
      .WIDTH(RamWidth)
  ) u_message_ram (
      .clk  (clk),
      .en   (e_en),
      .we   (e_we),
      .addr (e_addr),
      .wdata({(RamWidth - MessagesPerWord * LDPC_R_W)'(0), pending_slots_q}),
      .rdata(e_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else if (w_valid_q) begin
      pending_valid_q <= 1'b1;
    end else if (e_flush) begin
      pending_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_valid_q) begin
      pending_word_q <= w_entry_q[DEC_CODE_ADDR_W-1:SlotWidth];
      pending_slots_q[LDPC_R_W*w_entry_q[SlotWidth-1:0]+:LDPC_R_W] <= w_message_q;
    end
  end

  // posterior read, message of the last iteration
  logic                            b_valid_q;
  logic                            b_last_q;
  logic        [   LDPC_COL_W-1:0] b_column_q;
  logic        [PositionWidth-1:0] b_position_q;
  logic signed [     LDPC_R_W-1:0] b_message_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  // every message counts as 0 in the first iteration, so the memory needs no clearing
  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_last_q     <= a_last_q;
      b_column_q   <= a_column_q;
      b_position_q <= a_position_q;
      b_message_q  <= first_iteration_q ? '0 : e_rdata[LDPC_R_W*a_slot_q+:LDPC_R_W];
    end
  end

  // check node
  logic                       write_issue;
  logic [     LDPC_COL_W-1:0] w_column;
  logic [       LDPC_L_W-1:0] w_posterior;
  logic [DEC_CODE_ADDR_W-1:0] write_entry_q;

  assign write_issue = state_q == LDPC_WRITE;

  rb_dec_ldpc_row u_row (
      .clk           (clk),
      .rst_n         (rst_n),
      .entry_valid   (b_valid_q),
      .entry_last    (b_last_q),
      .entry_column  (b_column_q),
      .entry_position(b_position_q),
      .entry_message (b_message_q),
      .posterior     (p_rdata[LDPC_L_W-1:0]),
      .read_done     (row_read_done),
      .write_issue   (write_issue),
      .write_done    (row_write_done),
      .update_valid  (w_valid_q),
      .update_column (w_column),
      .update_value  (w_posterior),
      .update_message(w_message_q)
  );

  always_ff @(posedge clk) begin
    if (row_start) begin
      write_entry_q <= row_start_entry;
    end else if (write_issue) begin
      write_entry_q <= write_entry_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_issue) begin
      w_entry_q <= write_entry_q;
    end
  end

  // posterior port: load writes, read pass reads, write pass writes, never two at once
  always_comb begin
    p_en    = load_valid_q || a_valid_q || w_valid_q;
    p_we    = load_valid_q || w_valid_q;
    p_addr  = RamAddrWidth'(a_column_q);
    p_wdata = w_posterior;
    if (load_valid_q) begin
      p_addr  = RamAddrWidth'(load_write_column_q);
      p_wdata = LDPC_L_W'($signed(load_soft)) <<< LDPC_LOAD_SHIFT;
    end else if (w_valid_q) begin
      p_addr = RamAddrWidth'(w_column);
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid_q) begin
      hard_q[load_write_column_q] <= load_soft[DEC_SOFT_W-1];
    end else if (w_valid_q) begin
      hard_q[w_column] <= w_posterior[LDPC_L_W-1];
    end
  end

  // syndrome of the hard decisions
  logic syndrome_start;

  rb_dec_ldpc_syndrome u_syndrome (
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
  logic [DEC_PART_BITS_W-1:0] output_column_q;
  logic                       output_last;

  assign output_last = output_column_q == output_end_q;

  // the next row starts after the last write of this one, so the read pass always finds the
  // posteriors that the row before wrote
  always_comb begin
    row_start = 1'b0;
    row_start_entry = next_row_entry_q;
    syndrome_start = 1'b0;
    if (state_q == LDPC_LOAD && load_last) begin
      row_start = 1'b1;
      row_start_entry = base_q;
    end else if (state_q == LDPC_DECIDE && !decode_end) begin
      row_start = 1'b1;
      row_start_entry = base_q;
    end else if (row_write_done) begin
      row_start = row_q != row_end_q;
      syndrome_start = row_q == row_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LDPC_IDLE;
    end else begin
      unique case (state_q)
        LDPC_IDLE: if (start_take) state_q <= LDPC_LOAD;
        LDPC_LOAD: if (load_last) state_q <= LDPC_READ;
        LDPC_READ: if (row_read_done) state_q <= LDPC_WRITE;
        LDPC_WRITE: if (row_write_done) state_q <= syndrome_start ? LDPC_SYNDROME : LDPC_READ;
        LDPC_SYNDROME: if (syndrome_done) state_q <= LDPC_DECIDE;
        LDPC_DECIDE: state_q <= decode_end ? LDPC_OUTPUT : LDPC_READ;
        LDPC_OUTPUT: if (output_last) state_q <= LDPC_DONE;
        LDPC_DONE: state_q <= LDPC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iteration_q       <= '0;
      first_iteration_q <= 1'b0;
      row_q             <= '0;
    end else if (state_q == LDPC_LOAD) begin
      iteration_q       <= LDPC_ITER_W'(1);
      first_iteration_q <= 1'b1;
      row_q             <= '0;
    end else if (state_q == LDPC_DECIDE) begin
      iteration_q       <= iteration_q + 1'b1;
      first_iteration_q <= 1'b0;
      row_q             <= '0;
    end else if (row_write_done) begin
      row_q <= row_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_column_q <= '0;
    end else if (state_q == LDPC_DECIDE) begin
      output_column_q <= '0;
    end else if (state_q == LDPC_OUTPUT) begin
      output_column_q <= output_column_q + 1'b1;
    end
  end

  // results
  logic                       bit_valid_q;
  logic [DEC_PART_BITS_W-1:0] bit_addr_q;
  logic                       bit_value_q;
  logic                       done_valid_q;
  logic                       done_zero_q;
  logic [    LDPC_ITER_W-1:0] done_iterations_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit_valid_q  <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      bit_valid_q  <= state_q == LDPC_OUTPUT;
      done_valid_q <= state_q == LDPC_DONE;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == LDPC_OUTPUT) begin
      bit_addr_q  <= output_column_q;
      bit_value_q <= hard_q[LDPC_COL_W'(output_column_q)];
    end
    if (state_q == LDPC_DECIDE && decode_end) begin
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
