module rb_code_ram_gen
  import rb_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       start,
    input  logic [                    CODE_ADDR_W-1:0] ram_base,
    input  logic [                     CHIP_IDX_W-1:0] length,
    input  logic [                     CHIP_IDX_W-1:0] first_chip,
    input  logic [                   CHIP_BEATS_W-1:0] beats,
    output logic                                       fetch_valid,
    output logic [CODE_ADDR_W-$clog2(CODE_WORD_W)-1:0] fetch_word,
    input  logic                                       fetch_taken,
    input  logic                                       fill_valid,
    input  logic [                    CODE_WORD_W-1:0] fill_data,
    output logic                                       out_valid,
    input  logic                                       out_ready,
    output logic [                      CHIP_BEAT-1:0] out_bits
);

  localparam int WordAddrWidth = CODE_ADDR_W - $clog2(CODE_WORD_W);
  localparam int TailWidth = CHIP_BEAT - 1;
  localparam int WindowWidth = CODE_WORD_W + TailWidth;
  localparam int CountWidth = 6;
  localparam int ShiftWidth = 5;
  localparam int BeatCountWidth = CHIP_BEATS_W + 1;
  localparam int PartSlots = 2;
  localparam int PartCountWidth = $clog2(PartSlots + 1);
  localparam int OffsetWidth = $clog2(WindowWidth);

  typedef enum logic [1:0] {
    PLAN_IDLE,
    PLAN_SETUP,
    PLAN_END,
    PLAN_RUN
  } plan_state_t;

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_REQUEST,
    FETCH_WAIT
  } fetch_state_t;

  // contiguous run of bits
  typedef struct packed {
    logic [CODE_ADDR_W-1:0]   addr;
    logic [WordAddrWidth-1:0] last_word;
    logic [CountWidth-1:0]    count;
    logic [ShiftWidth-1:0]    shift;
    logic                     last;
  } part_t;

  plan_state_t                       plan_state_q;
  logic         [   CODE_ADDR_W-1:0] base_q;
  logic         [    CHIP_IDX_W-1:0] length_q;
  logic         [    CHIP_IDX_W-1:0] first_q;
  logic         [BeatCountWidth-1:0] beats_q;
  logic         [BeatCountWidth-1:0] planned_q;
  logic                              second_half_q;
  logic         [   CODE_ADDR_W-1:0] part_addr_q;
  logic         [    CHIP_IDX_W-1:0] to_end_q;
  logic         [    CHIP_IDX_W-1:0] length_minus_beat_q;
  logic         [    CHIP_IDX_W-1:0] length_minus_one_q;
  logic         [   CODE_ADDR_W-1:0] base_plus_beat_q;
  logic         [   CODE_ADDR_W-1:0] base_plus_last_q;
  logic         [ WordAddrWidth-1:0] code_end_q;

  part_t                             part_q              [PartSlots];
  logic                              part_write_q;
  logic                              part_read_q;
  logic         [PartCountWidth-1:0] part_count_q;

  fetch_state_t                      fetch_state_q;
  logic         [ WordAddrWidth-1:0] fetch_word_q;
  logic                              fetch_advance_q;
  logic         [   CODE_WORD_W-1:0] word_q;
  logic         [     TailWidth-1:0] tail_q;
  logic         [ WordAddrWidth-1:0] tag_q;
  logic         [ WordAddrWidth-1:0] next_tag_q;
  logic         [ WordAddrWidth-1:0] tail_tag_q;
  logic                              word_valid_q;
  logic                              tail_valid_q;

  logic                              extract_valid_q;
  logic         [     CHIP_BEAT-1:0] extract_bits_q;
  logic         [    CountWidth-1:0] extract_count_q;
  logic         [    ShiftWidth-1:0] extract_shift_q;
  logic                              extract_last_q;
  logic         [     CHIP_BEAT-1:0] beat_q;
  logic                              out_valid_q;
  logic         [     CHIP_BEAT-1:0] out_bits_q;

  part_t                             head;
  part_t                             plan_part;
  logic                              plan_push;
  logic                              wrap_beat;
  logic                              exact_end;
  logic         [ WordAddrWidth-1:0] head_word;
  logic                              in_word;
  logic                              in_tail;
  logic                              hit;
  logic                              extract_consume;
  logic                              extract_accept;
  logic                              part_pop;
  logic         [   OffsetWidth-1:0] window_offset;
  logic         [   WindowWidth-1:0] window;
  logic         [     CHIP_BEAT-1:0] masked;
  logic         [     CHIP_BEAT-1:0] merged;

  // beat plan
  assign wrap_beat = to_end_q < CHIP_IDX_W'(CHIP_BEAT);
  assign exact_end = to_end_q == CHIP_IDX_W'(CHIP_BEAT);
  assign plan_push = plan_state_q == PLAN_RUN && planned_q != beats_q &&
      part_count_q != PartCountWidth'(PartSlots);

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // word part only
    logic [CODE_ADDR_W-1:0] beat_end;
    logic [CODE_ADDR_W-1:0] restart_end;
    // verilator lint_on UNUSEDSIGNAL

    beat_end = part_addr_q + CODE_ADDR_W'(CHIP_BEAT - 1);
    restart_end = base_plus_last_q - CODE_ADDR_W'(to_end_q);

    if (!wrap_beat) begin
      plan_part = '{
          addr: part_addr_q,
          last_word: beat_end[CODE_ADDR_W-1:CODE_BIT_W],
          count: CountWidth'(CHIP_BEAT),
          shift: '0,
          last: 1'b1
      };
    end else if (!second_half_q) begin
      plan_part = '{
          addr: part_addr_q,
          last_word: code_end_q,
          count: CountWidth'(to_end_q),
          shift: '0,
          last: 1'b0
      };
    end else begin
      plan_part = '{
          addr: base_q,
          last_word: restart_end[CODE_ADDR_W-1:CODE_BIT_W],
          count: CountWidth'(CHIP_BEAT) - CountWidth'(to_end_q),
          shift: ShiftWidth'(to_end_q),
          last: 1'b1
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_state_q <= PLAN_IDLE;
    end else begin
      case (plan_state_q)
        PLAN_IDLE: if (start) plan_state_q <= PLAN_SETUP;
        PLAN_SETUP: plan_state_q <= PLAN_END;
        PLAN_END: plan_state_q <= PLAN_RUN;
        PLAN_RUN: begin
          if (planned_q == beats_q && part_count_q == '0 && !extract_valid_q) begin
            plan_state_q <= PLAN_IDLE;
          end
        end
        default: plan_state_q <= PLAN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      base_q   <= ram_base;
      length_q <= length;
      first_q  <= first_chip;
      beats_q  <= {beats == '0, beats};
    end

    if (plan_state_q == PLAN_SETUP) begin
      part_addr_q <= base_q + CODE_ADDR_W'(first_q);
      to_end_q <= length_q - first_q;
      length_minus_beat_q <= length_q - CHIP_IDX_W'(CHIP_BEAT);
      length_minus_one_q <= length_q - CHIP_IDX_W'(1);
      base_plus_beat_q <= base_q + CODE_ADDR_W'(CHIP_BEAT);
      base_plus_last_q <= base_q + CODE_ADDR_W'(CHIP_BEAT - 1);
      planned_q <= '0;
      second_half_q <= 1'b0;
    end

    if (plan_state_q == PLAN_END) begin
      code_end_q <= WordAddrWidth'((base_q + CODE_ADDR_W'(length_minus_one_q)) >>
                                   (CODE_ADDR_W - WordAddrWidth));
    end

    if (plan_push) begin
      if (!wrap_beat) begin
        part_addr_q <= exact_end ? base_q : part_addr_q + CODE_ADDR_W'(CHIP_BEAT);
        to_end_q <= exact_end ? length_q : to_end_q - CHIP_IDX_W'(CHIP_BEAT);
        planned_q <= planned_q + BeatCountWidth'(1);
      end else if (!second_half_q) begin
        second_half_q <= 1'b1;
      end else begin
        part_addr_q <= base_plus_beat_q - CODE_ADDR_W'(to_end_q);
        to_end_q <= length_minus_beat_q + to_end_q;
        second_half_q <= 1'b0;
        planned_q <= planned_q + BeatCountWidth'(1);
      end
    end
  end

  // part queue
  assign head = part_q[part_read_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_write_q <= 1'b0;
      part_read_q  <= 1'b0;
      part_count_q <= '0;
    end else begin
      if (plan_push) part_write_q <= !part_write_q;
      if (part_pop) part_read_q <= !part_read_q;
      part_count_q <= part_count_q + PartCountWidth'(plan_push) - PartCountWidth'(part_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (plan_push) part_q[part_write_q] <= plan_part;
  end

  // word cache
  assign head_word = head.addr[CODE_ADDR_W-1:CODE_BIT_W];
  assign in_word = head_word == tag_q;
  assign in_tail = tail_valid_q && head_word == tail_tag_q;
  assign hit = word_valid_q && head.last_word == tag_q && (in_word || in_tail);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_q <= FETCH_IDLE;
      word_valid_q  <= 1'b0;
      tail_valid_q  <= 1'b0;
    end else begin
      if (start) begin
        word_valid_q <= 1'b0;
        tail_valid_q <= 1'b0;
      end

      case (fetch_state_q)
        FETCH_IDLE: if (part_count_q != '0 && !hit) fetch_state_q <= FETCH_REQUEST;
        FETCH_REQUEST: if (fetch_taken) fetch_state_q <= FETCH_WAIT;
        FETCH_WAIT: begin
          if (fill_valid) begin
            fetch_state_q <= FETCH_IDLE;
            word_valid_q  <= 1'b1;
            tail_valid_q  <= fetch_advance_q && word_valid_q;
          end
        end
        default: fetch_state_q <= FETCH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_state_q == FETCH_IDLE) begin
      fetch_advance_q <= word_valid_q && in_word && head.last_word == next_tag_q;
      fetch_word_q <= word_valid_q && in_word && head.last_word == next_tag_q ? next_tag_q
                                                                                 : head_word;
    end

    if (fetch_state_q == FETCH_WAIT && fill_valid) begin
      word_q <= fill_data;
      tag_q <= fetch_word_q;
      next_tag_q <= fetch_word_q + WordAddrWidth'(1);
      if (fetch_advance_q) begin
        tail_q <= word_q[CODE_WORD_W-1-:TailWidth];
        tail_tag_q <= tag_q;
      end
    end
  end

  assign fetch_valid = fetch_state_q == FETCH_REQUEST;
  assign fetch_word = fetch_word_q;

  // part extraction
  assign extract_consume = !(extract_last_q && out_valid_q && !out_ready);
  assign extract_accept = !extract_valid_q || extract_consume;
  assign part_pop = part_count_q != '0 && hit && extract_accept;
  assign window = {word_q, tail_q};
  assign window_offset = in_word ? {1'b0, head.addr[CODE_BIT_W-1:0]} + OffsetWidth'(TailWidth) :
      {1'b0, head.addr[CODE_BIT_W-1:0] - CODE_BIT_W'(CODE_WORD_W - TailWidth)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      extract_valid_q <= 1'b0;
    end else if (extract_accept) begin
      extract_valid_q <= part_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (part_pop) begin
      extract_bits_q  <= CHIP_BEAT'(window >> window_offset);
      extract_count_q <= head.count;
      extract_shift_q <= head.shift;
      extract_last_q  <= head.last;
    end
  end

  // merge parts into the beat
  always_comb begin
    for (int bit_index = 0; bit_index < CHIP_BEAT; bit_index++) begin
      masked[bit_index] = extract_bits_q[bit_index] && bit_index < int'(extract_count_q);
    end
    merged = beat_q | (masked << extract_shift_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      if (out_valid_q && out_ready) out_valid_q <= 1'b0;
      if (extract_valid_q && extract_consume && extract_last_q) out_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      beat_q <= '0;
    end else if (extract_valid_q && extract_consume) begin
      if (extract_last_q) begin
        out_bits_q <= merged;
        beat_q <= '0;
      end else begin
        beat_q <= merged;
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_bits  = out_bits_q;

endmodule
