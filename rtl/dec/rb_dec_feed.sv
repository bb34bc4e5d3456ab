module rb_dec_feed
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 8
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  start,
    input  logic                                                  abort,
    // verilator lint_off UNUSEDSIGNAL
    // alignment settings and reserved fields
    input  dec_format_t                                           format,
    input  dec_region_t                                           region,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [ DEC_SYM_ADDR_W-1:0]                     first,
    input  logic                                                  inverted,
    output logic                                                  idle,
    output logic                                                  done,
    output logic                                                  mem_rd_valid,
    input  logic                                                  mem_rd_ready,
    output logic        [DEC_WORD_ADDR_W-1:0]                     mem_rd_addr,
    input  logic                                                  mem_rd_data_valid,
    input  logic        [     DEC_WORD_W-1:0]                     mem_rd_data,
    output logic                                                  buf_we,
    output logic        [ DEC_BUF_ADDR_W-4:0]                     buf_waddr,
    output logic        [               31:0]                     buf_wdata,
    output logic        [ DEC_SECTIONS*2-1:0][DEC_BUF_ADDR_W-1:0] part_base
);

  localparam int unsigned Parts = DEC_SECTIONS * 2;
  localparam int unsigned PartW = $clog2(Parts);
  localparam int unsigned AbsW = DEC_SYM_ADDR_W + 1;
  localparam int unsigned CountW = $clog2(OUTSTANDING + 1);
  localparam int unsigned SlotW = $clog2(OUTSTANDING);
  localparam int unsigned LaneW = $clog2(DEC_WORD_SYMBOLS);
  localparam int unsigned OffsetW = DEC_DIM_W;
  localparam int unsigned WindowExtra = 2 * VIT_DEPTH + 1;
  localparam int unsigned PackSymbols = 8;

  typedef enum logic [2:0] {
    FEED_IDLE,
    FEED_SETUP,
    FEED_LOAD,
    FEED_RUN,
    FEED_FLUSH,
    FEED_LAST,
    FEED_END,
    FEED_DRAIN
  } feed_state_t;

  feed_state_t state_q;
  feed_state_t state_d;

  // job constants
  logic [AbsW-1:0] first_q;
  logic [AbsW-1:0] first_wrap_q;
  logic [AbsW-1:0] region_end_q;
  logic [AbsW-1:0] region_symbols;

  assign region_symbols = AbsW'(region.size) << LaneW;

  always_ff @(posedge clk) begin
    if (state_q == FEED_SETUP) begin
      first_q <= AbsW'(first);
      first_wrap_q <= AbsW'(first) - region_symbols;
      region_end_q <= (AbsW'(region.base) << LaneW) + region_symbols;
    end
  end

  // section settings
  dec_section_t section;
  logic [1:0] section_q;
  logic linear_q;
  logic mask_mode_q;
  logic by_columns_q;
  logic [DEC_DIM_W-1:0] inner_last_q;
  logic [DEC_DIM_W-1:0] outer_last_q;
  logic [DEC_DIM_W-1:0] stride_q;
  logic [DEC_ROW_MASK_W-1:0] row_mask_q;
  logic final_section;
  logic interleaver;

  // sections padded to the index range, so a read past the third gives zero
  dec_section_t [3:0] sections;

  assign sections = {$bits(dec_section_t)'(0), format.sections};
  assign section = sections[section_q];
  assign interleaver = !format.ctrl.continuous && section.ctrl.kind == SECTION_INTERLEAVER;
  // the third section ends the frame whatever the count says, so a format rewritten in use
  // cannot run the walk past it
  assign final_section = format.ctrl.continuous || section_q == format.ctrl.sections - 2'd1 ||
      section_q == 2'(DEC_SECTIONS - 1);

  always_ff @(posedge clk) begin
    if (state_q == FEED_LOAD) begin
      linear_q <= !interleaver;
      mask_mode_q <= interleaver && section.ctrl.two && section.ctrl.mask_split;
      by_columns_q <= section.ctrl.by_columns;
      if (format.ctrl.continuous) begin
        inner_last_q <= format.ctrl.frame_len + DEC_DIM_W'(WindowExtra - 1);
      end else if (!interleaver) begin
        inner_last_q <= section.ctrl.length - 1'b1;
      end else begin
        inner_last_q <= (section.ctrl.by_columns ? section.dims.columns : section.dims.rows) - 1'b1;
      end
      outer_last_q <= (section.ctrl.by_columns ? section.dims.rows : section.dims.columns) - 1'b1;
      stride_q <= section.ctrl.by_columns ? section.dims.rows : section.dims.columns;
      row_mask_q <= section.split;
    end
  end

  // address generator
  logic advance;
  logic pass_q;
  logic [DEC_DIM_W-1:0] inner_q;
  logic [DEC_DIM_W-1:0] outer_q;
  logic [OffsetW-1:0] offset_q;
  logic [OffsetW-1:0] outer_offset_q;
  logic [OffsetW-1:0] section_offset_q;
  logic [DEC_BUF_ADDR_W-1:0] emitted_q;
  logic [PartW-1:0] part_q;
  logic [LaneW-1:0] row;
  logic emit;
  logic inner_end;
  logic outer_end;
  logic section_end;
  logic pass_end;

  assign row = LaneW'(by_columns_q ? outer_q : inner_q);
  assign emit = state_q == FEED_RUN && (!mask_mode_q || row_mask_q[row] == pass_q);
  assign inner_end = inner_q == inner_last_q;
  assign outer_end = linear_q || outer_q == outer_last_q;
  assign pass_end = inner_end && outer_end;
  assign section_end = pass_end && (!mask_mode_q || pass_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      section_q <= '0;
      pass_q <= 1'b0;
      inner_q <= '0;
      outer_q <= '0;
      offset_q <= '0;
      outer_offset_q <= '0;
      section_offset_q <= '0;
      emitted_q <= '0;
      part_q <= '0;
    end else if (state_q == FEED_SETUP) begin
      section_q <= '0;
      offset_q <= '0;
      section_offset_q <= '0;
      emitted_q <= '0;
      part_q <= '0;
    end else if (state_q == FEED_LOAD) begin
      pass_q <= 1'b0;
      inner_q <= '0;
      outer_q <= '0;
      offset_q <= section_offset_q;
      outer_offset_q <= section_offset_q;
      part_q <= part_q + (interleaver && section.ctrl.two ? PartW'(2) : PartW'(1));
    end else if (state_q == FEED_RUN && advance) begin
      emitted_q <= emitted_q + DEC_BUF_ADDR_W'(emit);
      if (section_end) begin
        section_q <= section_q + 2'd1;
        section_offset_q <= offset_q + 1'b1;
      end else if (pass_end) begin
        pass_q <= 1'b1;
        inner_q <= '0;
        outer_q <= '0;
        offset_q <= section_offset_q;
        outer_offset_q <= section_offset_q;
      end else if (linear_q) begin
        inner_q  <= inner_q + 1'b1;
        offset_q <= offset_q + 1'b1;
      end else if (inner_end) begin
        inner_q <= '0;
        outer_q <= outer_q + 1'b1;
        offset_q <= outer_offset_q + 1'b1;
        outer_offset_q <= outer_offset_q + 1'b1;
      end else begin
        inner_q  <= inner_q + 1'b1;
        offset_q <= offset_q + stride_q;
      end
    end
  end

  // codeword starts in the buffer
  logic [Parts-1:0][DEC_BUF_ADDR_W-1:0] part_base_q;

  always_ff @(posedge clk) begin
    if (state_q == FEED_LOAD) begin
      part_base_q[part_q] <= emitted_q;
      if (interleaver && section.ctrl.two && !section.ctrl.mask_split) begin
        part_base_q[part_q+1'b1] <= emitted_q + DEC_BUF_ADDR_W'(section.split);
      end
    end else if (state_q == FEED_RUN && advance && pass_end && !section_end) begin
      part_base_q[part_q-1'b1] <= emitted_q + DEC_BUF_ADDR_W'(emit);
    end
  end

  assign part_base = part_base_q;

  // region wrap
  logic fifo_full;
  logic wrap_valid_q;
  logic [AbsW-1:0] plain_q;
  logic [AbsW-1:0] wrapped_q;
  logic read_valid_q;
  logic [DEC_SYM_ADDR_W-1:0] read_addr_q;
  logic grant;
  logic pipe_busy;

  assign grant   = read_valid_q && mem_rd_ready && !fifo_full;
  assign advance = !read_valid_q || grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrap_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else if (state_q == FEED_DRAIN || abort) begin
      wrap_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else if (advance) begin
      wrap_valid_q <= emit;
      read_valid_q <= wrap_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      plain_q <= first_q + AbsW'(offset_q);
      wrapped_q <= first_wrap_q + AbsW'(offset_q);
      read_addr_q <= DEC_SYM_ADDR_W'(plain_q >= region_end_q ? wrapped_q : plain_q);
    end
  end

  assign mem_rd_valid = read_valid_q && !fifo_full;
  assign mem_rd_addr  = read_addr_q[DEC_SYM_ADDR_W-1:LaneW];

  // lanes of the reads in flight
  logic [OUTSTANDING-1:0][LaneW-1:0] lane_q;
  logic [SlotW-1:0] push_slot_q;
  logic [SlotW-1:0] pop_slot_q;
  logic [CountW-1:0] count_q;

  assign fifo_full = count_q == CountW'(OUTSTANDING);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_slot_q <= '0;
      pop_slot_q <= '0;
      count_q <= '0;
    end else begin
      if (grant) push_slot_q <= push_slot_q + 1'b1;
      if (mem_rd_data_valid) pop_slot_q <= pop_slot_q + 1'b1;
      count_q <= count_q + CountW'(grant) - CountW'(mem_rd_data_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (grant) lane_q[push_slot_q] <= read_addr_q[LaneW-1:0];
  end

  // returned words
  logic word_valid_q;
  logic [DEC_WORD_W-1:0] word_q;
  logic [LaneW-1:0] word_lane_q;
  logic keep;

  assign keep = state_q != FEED_DRAIN && state_q != FEED_IDLE && !abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= mem_rd_data_valid && keep;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_rd_data_valid) begin
      word_q <= mem_rd_data;
      word_lane_q <= lane_q[pop_slot_q];
    end
  end

  // symbol select and inversion
  logic symbol_valid_q;
  logic [DEC_SOFT_W-1:0] symbol_q;
  logic [DEC_SOFT_W-1:0] symbol;

  assign symbol = word_q[word_lane_q*DEC_SOFT_W+:DEC_SOFT_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_valid_q <= 1'b0;
    end else begin
      symbol_valid_q <= word_valid_q && keep;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_q) symbol_q <= inverted ? -symbol : symbol;
  end

  // packing, eight symbols a buffer word
  logic [PackSymbols-1:0][DEC_SOFT_W-1:0] pack_q;
  logic [DEC_BUF_ADDR_W-1:0] written_q;
  logic [PackSymbols-1:0][DEC_SOFT_W-1:0] pack_next;
  logic buf_we_q;
  logic [DEC_BUF_ADDR_W-4:0] buf_waddr_q;
  logic [31:0] buf_wdata_q;
  logic pack_full;
  logic pack_partial;

  always_comb begin
    pack_next = pack_q;
    pack_next[written_q[2:0]] = symbol_q;
  end

  assign pack_full = symbol_valid_q && written_q[2:0] == 3'd7;
  assign pack_partial = state_q == FEED_LAST && written_q[2:0] != 3'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      buf_we_q  <= 1'b0;
    end else begin
      if (state_q == FEED_SETUP) written_q <= '0;
      else if (symbol_valid_q) written_q <= written_q + 1'b1;
      buf_we_q <= pack_full || pack_partial;
    end
  end

  always_ff @(posedge clk) begin
    if (symbol_valid_q) pack_q <= pack_next;
    if (pack_full || pack_partial) begin
      buf_waddr_q <= written_q[DEC_BUF_ADDR_W-1:3];
      buf_wdata_q <= pack_full ? pack_next : pack_q;
    end
  end

  assign buf_we = buf_we_q;
  assign buf_waddr = buf_waddr_q;
  assign buf_wdata = buf_wdata_q;

  // sequence
  assign pipe_busy = wrap_valid_q || read_valid_q || count_q != '0 || word_valid_q ||
      symbol_valid_q;

  always_comb begin
    state_d = state_q;
    case (state_q)
      FEED_IDLE:  if (start) state_d = FEED_SETUP;
      FEED_SETUP: state_d = FEED_LOAD;
      FEED_LOAD:  state_d = FEED_RUN;
      FEED_RUN: begin
        if (advance && section_end) state_d = final_section ? FEED_FLUSH : FEED_LOAD;
      end
      FEED_FLUSH: if (!pipe_busy) state_d = FEED_LAST;
      FEED_LAST:  state_d = FEED_END;
      FEED_END:   state_d = FEED_IDLE;
      FEED_DRAIN: if (count_q == '0) state_d = FEED_IDLE;
      default:    state_d = FEED_IDLE;
    endcase
    if (abort && state_q != FEED_IDLE) state_d = FEED_DRAIN;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) state_q <= FEED_IDLE;
    else state_q <= state_d;
  end

  assign idle = state_q == FEED_IDLE;
  assign done = state_q == FEED_END;

endmodule
