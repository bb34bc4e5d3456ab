module rb_code_port
  import rb_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              active,
    input  logic                                              req_valid,
    output logic                                              req_ready,
    input  logic        [                           CH_W-1:0] req_ch,
    input  logic        [                         SLOT_W-1:0] req_pilot_slot,
    input  logic        [                         SLOT_W-1:0] req_data_slot,
    input  logic                                              req_data_en,
    input  logic        [                     CHIP_IDX_W-1:0] req_start,
    input  logic        [                   CHIP_BEATS_W-1:0] req_beats,
    input  lfsr_state_t                                       req_pilot_lfsr,
    input  lfsr_state_t                                       req_data_lfsr,
    input  logic        [                     CHIP_IDX_W-1:0] req_capture,
    input  logic        [                      SEC_IDX_W-1:0] req_pilot_sec_base,
    input  logic        [                      SEC_LEN_W-1:0] req_pilot_sec_len,
    input  logic        [                      SEC_IDX_W-1:0] req_pilot_sec_idx,
    input  logic        [                      SEC_IDX_W-1:0] req_data_sec_base,
    input  logic        [                      SEC_LEN_W-1:0] req_data_sec_len,
    input  logic        [                      SEC_IDX_W-1:0] req_data_sec_idx,
    output logic                                              beat_valid,
    output logic                                              beat_last,
    output logic        [                      CHIP_BEAT-1:0] beat_pilot,
    output logic        [                      CHIP_BEAT-1:0] beat_data,
    output logic        [                 SEC_NEIGHBOURS-1:0] sec_pilot,
    output logic        [                 SEC_NEIGHBOURS-1:0] sec_data,
    output lfsr_state_t                                       next_pilot_lfsr,
    output lfsr_state_t                                       next_data_lfsr,
    output logic                                              slot_req,
    output logic        [                         SLOT_W-1:0] slot_addr,
    input  logic                                              slot_grant,
    input  code_slot_t                                        slot_rdata,
    output logic                                              sec_req,
    output logic        [                CH_W+SEC_WORD_W-1:0] sec_word,
    output logic        [                     CODE_BIT_W-1:0] sec_offset,
    input  logic                                              sec_grant,
    input  logic                                              sec_rdata,
    output logic                                              code_req,
    output logic        [CODE_ADDR_W-$clog2(CODE_WORD_W)-1:0] code_word,
    input  logic                                              code_grant,
    input  logic        [                    CODE_WORD_W-1:0] code_fill
);

  localparam int WordAddrWidth = CODE_ADDR_W - $clog2(CODE_WORD_W);
  localparam int Codes = 2;
  localparam int SecChips = Codes * SEC_NEIGHBOURS;
  localparam int SecChipWidth = 3;
  localparam int SecStages = 2;

  typedef enum logic [1:0] {
    PORT_IDLE,
    PORT_RUN
  } port_state_t;

  port_state_t                      state_q;
  logic        [          CH_W-1:0] ch_q;
  logic        [        SLOT_W-1:0] pilot_slot_q;
  logic        [        SLOT_W-1:0] data_slot_q;
  logic                             data_en_q;
  logic        [    CHIP_IDX_W-1:0] start_q;
  logic        [  CHIP_BEATS_W-1:0] beats_q;
  lfsr_state_t                      pilot_lfsr_q;
  lfsr_state_t                      data_lfsr_q;
  logic        [    CHIP_IDX_W-1:0] capture_q;
  logic        [  CHIP_BEATS_W-1:0] sent_q;

  // slot lookups
  logic                             pilot_lookup_q;
  logic                             data_lookup_q;
  logic        [         Codes-1:0] slot_valid_d1_q;
  logic        [         Codes-1:0] slot_valid_d2_q;
  logic                             pilot_ready_q;
  logic                             data_ready_q;
  logic                             pilot_lfsr_code_q;
  logic                             data_lfsr_code_q;

  // secondary chips
  logic        [     SecStages-1:0] sec_stage_q;
  logic        [     SEC_IDX_W-1:0] sec_base_q        [   Codes];
  logic        [     SEC_LEN_W-1:0] sec_len_q         [   Codes];
  logic        [     SEC_IDX_W-1:0] sec_idx_q         [   Codes];
  logic        [     SEC_IDX_W-1:0] sec_pos_q         [SecChips];
  logic        [     SEC_IDX_W-1:0] sec_bit_addr_q    [SecChips];
  logic        [      SecChips-1:0] sec_needed_q;
  logic        [  SecChipWidth-1:0] sec_next_q;
  logic                             sec_issuing_q;
  logic        [  SecChipWidth-1:0] sec_chip_d1_q;
  logic        [  SecChipWidth-1:0] sec_chip_d2_q;
  logic                             sec_valid_d1_q;
  logic                             sec_valid_d2_q;
  logic        [      SecChips-1:0] sec_bits_q;
  logic                             sec_done;

  // code fetches
  logic                             prefer_data_q;
  logic                             fill_valid_d1_q;
  logic                             fill_valid_d2_q;
  logic                             fill_data_d1_q;
  logic                             fill_data_d2_q;

  // outputs
  logic                             beat_valid_q;
  logic                             beat_last_q;
  logic        [     CHIP_BEAT-1:0] beat_pilot_q;
  logic        [     CHIP_BEAT-1:0] beat_data_q;
  logic        [SEC_NEIGHBOURS-1:0] sec_pilot_q;
  logic        [SEC_NEIGHBOURS-1:0] sec_data_q;
  lfsr_state_t                      next_pilot_q;
  lfsr_state_t                      next_data_q;

  // generators
  logic                             pilot_start;
  logic                             data_start;
  code_slot_t                       slot_word;
  logic                             pilot_ram_fetch;
  logic                             data_ram_fetch;
  logic        [ WordAddrWidth-1:0] pilot_ram_word;
  logic        [ WordAddrWidth-1:0] data_ram_word;
  logic                             pick_data;
  logic                             pilot_ram_valid;
  logic                             data_ram_valid;
  logic                             pilot_lfsr_valid;
  logic                             data_lfsr_valid;
  logic        [     CHIP_BEAT-1:0] pilot_ram_bits;
  logic        [     CHIP_BEAT-1:0] data_ram_bits;
  logic        [     CHIP_BEAT-1:0] pilot_lfsr_bits;
  logic        [     CHIP_BEAT-1:0] data_lfsr_bits;
  lfsr_state_t                      pilot_capture;
  lfsr_state_t                      data_capture;
  logic                             pilot_avail;
  logic                             data_avail;
  logic                             emit;
  logic                             emit_last;

  assign req_ready = active && state_q == PORT_IDLE;

  // request
  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      ch_q <= req_ch;
      pilot_slot_q <= req_pilot_slot;
      data_slot_q <= req_data_slot;
      data_en_q <= req_data_en;
      start_q <= req_start;
      beats_q <= req_beats;
      pilot_lfsr_q <= req_pilot_lfsr;
      data_lfsr_q <= req_data_lfsr;
      capture_q <= req_capture;
      sec_base_q[0] <= req_pilot_sec_base;
      sec_len_q[0] <= req_pilot_sec_len;
      sec_idx_q[0] <= req_pilot_sec_idx;
      sec_base_q[1] <= req_data_sec_base;
      sec_len_q[1] <= req_data_en ? req_data_sec_len : '0;
      sec_idx_q[1] <= req_data_sec_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PORT_IDLE;
    end else begin
      case (state_q)
        PORT_IDLE: if (req_valid && req_ready) state_q <= PORT_RUN;
        PORT_RUN:  if (emit_last) state_q <= PORT_IDLE;
        default:   state_q <= PORT_IDLE;
      endcase
    end
  end

  // slot lookups, pilot first
  assign slot_req  = pilot_lookup_q || data_lookup_q;
  assign slot_addr = pilot_lookup_q ? pilot_slot_q : data_slot_q;
  assign slot_word = slot_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_lookup_q  <= 1'b0;
      data_lookup_q   <= 1'b0;
      slot_valid_d1_q <= '0;
      slot_valid_d2_q <= '0;
      pilot_ready_q   <= 1'b0;
      data_ready_q    <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        pilot_lookup_q <= 1'b1;
        data_lookup_q  <= req_data_en;
        pilot_ready_q  <= 1'b0;
        data_ready_q   <= !req_data_en;
      end else if (slot_grant) begin
        if (pilot_lookup_q) pilot_lookup_q <= 1'b0;
        else data_lookup_q <= 1'b0;
      end

      slot_valid_d1_q <= slot_grant ? {!pilot_lookup_q, pilot_lookup_q} : '0;
      slot_valid_d2_q <= slot_valid_d1_q;
      if (slot_valid_d2_q[0]) pilot_ready_q <= 1'b1;
      if (slot_valid_d2_q[1]) data_ready_q <= 1'b1;
    end
  end

  assign pilot_start = slot_valid_d2_q[0];
  assign data_start  = slot_valid_d2_q[1];

  always_ff @(posedge clk) begin
    if (pilot_start) pilot_lfsr_code_q <= slot_word.source == CODE_SRC_LFSR;
    if (data_start) data_lfsr_code_q <= slot_word.source == CODE_SRC_LFSR;
  end

  // secondary chip views padded to every code of sec_next_q, so that no read passes the end
  localparam int SecSlots = 8;

  logic [ SecSlots-1:0] sec_needed_pad;
  logic [SEC_IDX_W-1:0] sec_bit_addr_pad[SecSlots];

  assign sec_needed_pad = SecSlots'(sec_needed_q);

  for (genvar chip = 0; chip < SecSlots; chip++) begin : g_sec_pad
    if (chip < SecChips) begin : g_chip
      assign sec_bit_addr_pad[chip] = sec_bit_addr_q[chip];
    end else begin : g_none
      assign sec_bit_addr_pad[chip] = '0;
    end
  end

  // secondary chip reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec_stage_q <= '0;
      sec_issuing_q <= 1'b0;
      sec_valid_d1_q <= 1'b0;
      sec_valid_d2_q <= 1'b0;
    end else begin
      sec_stage_q <= {sec_stage_q[0], req_valid && req_ready};
      if (sec_stage_q[1]) sec_issuing_q <= 1'b1;
      else if (sec_issuing_q && (!sec_needed_pad[sec_next_q] || sec_grant) &&
               sec_next_q == SecChipWidth'(SecChips - 1)) begin
        sec_issuing_q <= 1'b0;
      end
      sec_valid_d1_q <= sec_grant;
      sec_valid_d2_q <= sec_valid_d1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sec_stage_q[0]) begin
      for (int code = 0; code < Codes; code++) begin
        sec_pos_q[SEC_NEIGHBOURS*code] <= sec_idx_q[code] == '0 ?
            SEC_IDX_W'(sec_len_q[code] - 1'b1) : sec_idx_q[code] - 1'b1;
        sec_pos_q[SEC_NEIGHBOURS*code+1] <= sec_idx_q[code];
        sec_pos_q[SEC_NEIGHBOURS*code+2] <= SEC_LEN_W'(sec_idx_q[code]) + 1'b1 == sec_len_q[code] ?
            '0 : sec_idx_q[code] + 1'b1;
        for (int chip = 0; chip < SEC_NEIGHBOURS; chip++) begin
          sec_needed_q[SEC_NEIGHBOURS*code+chip] <= sec_len_q[code] != '0;
        end
      end
    end

    if (sec_stage_q[1]) begin
      for (int chip = 0; chip < SecChips; chip++) begin
        sec_bit_addr_q[chip] <= sec_base_q[chip/SEC_NEIGHBOURS] + sec_pos_q[chip];
      end
      sec_next_q <= '0;
    end else if (sec_issuing_q && (!sec_needed_pad[sec_next_q] || sec_grant) &&
                 sec_next_q != SecChipWidth'(SecChips - 1)) begin
      sec_next_q <= sec_next_q + SecChipWidth'(1);
    end

    sec_chip_d1_q <= sec_next_q;
    sec_chip_d2_q <= sec_chip_d1_q;

    if (req_valid && req_ready) begin
      sec_bits_q <= '0;
    end else if (sec_valid_d2_q) begin
      sec_bits_q[sec_chip_d2_q] <= sec_rdata;
    end
  end

  assign sec_req = sec_issuing_q && sec_needed_pad[sec_next_q];
  assign sec_word = {ch_q, sec_bit_addr_pad[sec_next_q][SEC_IDX_W-1:CODE_BIT_W]};
  assign sec_offset = sec_bit_addr_pad[sec_next_q][CODE_BIT_W-1:0];
  assign sec_done = sec_stage_q == '0 && !sec_issuing_q && !sec_valid_d1_q && !sec_valid_d2_q;

  // code generators
  rb_code_ram_gen u_pilot_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (pilot_start && slot_word.source == CODE_SRC_RAM),
      .ram_base   (slot_word.ram_base),
      .length     (slot_word.length),
      .first_chip (start_q),
      .beats      (beats_q),
      .fetch_valid(pilot_ram_fetch),
      .fetch_word (pilot_ram_word),
      .fetch_taken(code_grant && !pick_data),
      .fill_valid (fill_valid_d2_q && !fill_data_d2_q),
      .fill_data  (code_fill),
      .out_valid  (pilot_ram_valid),
      .out_ready  (emit),
      .out_bits   (pilot_ram_bits)
  );

  rb_code_ram_gen u_data_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (data_start && slot_word.source == CODE_SRC_RAM),
      .ram_base   (slot_word.ram_base),
      .length     (slot_word.length),
      .first_chip (start_q),
      .beats      (beats_q),
      .fetch_valid(data_ram_fetch),
      .fetch_word (data_ram_word),
      .fetch_taken(code_grant && pick_data),
      .fill_valid (fill_valid_d2_q && fill_data_d2_q),
      .fill_data  (code_fill),
      .out_valid  (data_ram_valid),
      .out_ready  (emit),
      .out_bits   (data_ram_bits)
  );

  rb_code_lfsr_gen u_pilot_lfsr (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (pilot_start && slot_word.source == CODE_SRC_LFSR),
      .slot         (slot_word),
      .first_chip   (start_q),
      .capture_chip (capture_q),
      .beats        (beats_q),
      .first_state  (pilot_lfsr_q),
      .out_valid    (pilot_lfsr_valid),
      .out_ready    (emit),
      .out_bits     (pilot_lfsr_bits),
      .capture_state(pilot_capture)
  );

  rb_code_lfsr_gen u_data_lfsr (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (data_start && slot_word.source == CODE_SRC_LFSR),
      .slot         (slot_word),
      .first_chip   (start_q),
      .capture_chip (capture_q),
      .beats        (beats_q),
      .first_state  (data_lfsr_q),
      .out_valid    (data_lfsr_valid),
      .out_ready    (emit),
      .out_bits     (data_lfsr_bits),
      .capture_state(data_capture)
  );

  // code RAM fetches
  assign pick_data = data_ram_fetch && (!pilot_ram_fetch || prefer_data_q);
  assign code_req  = pilot_ram_fetch || data_ram_fetch;
  assign code_word = pick_data ? data_ram_word : pilot_ram_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_data_q   <= 1'b0;
      fill_valid_d1_q <= 1'b0;
      fill_valid_d2_q <= 1'b0;
    end else begin
      if (code_grant) prefer_data_q <= !pick_data;
      fill_valid_d1_q <= code_grant;
      fill_valid_d2_q <= fill_valid_d1_q;
    end
  end

  always_ff @(posedge clk) begin
    fill_data_d1_q <= pick_data;
    fill_data_d2_q <= fill_data_d1_q;
  end

  // beat release
  assign pilot_avail = pilot_ready_q && (pilot_lfsr_code_q ? pilot_lfsr_valid : pilot_ram_valid);
  assign data_avail = data_ready_q &&
      (!data_en_q || (data_lfsr_code_q ? data_lfsr_valid : data_ram_valid));
  assign emit = state_q == PORT_RUN && pilot_avail && data_avail && (sent_q != '0 || sec_done);
  assign emit_last = emit && sent_q + CHIP_BEATS_W'(1) == beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= emit;
      beat_last_q  <= emit_last;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      sent_q <= '0;
    end else if (emit) begin
      sent_q <= sent_q + CHIP_BEATS_W'(1);
    end

    if (emit) begin
      beat_pilot_q <= pilot_lfsr_code_q ? pilot_lfsr_bits : pilot_ram_bits;
      beat_data_q  <= !data_en_q ? '0 : data_lfsr_code_q ? data_lfsr_bits : data_ram_bits;
    end

    if (emit && sent_q == '0) begin
      sec_pilot_q <= sec_bits_q[SEC_NEIGHBOURS-1:0];
      sec_data_q  <= sec_bits_q[SecChips-1:SEC_NEIGHBOURS];
    end

    if (emit_last) begin
      next_pilot_q <= pilot_lfsr_code_q ? pilot_capture : '0;
      next_data_q  <= data_en_q && data_lfsr_code_q ? data_capture : '0;
    end
  end

  assign beat_valid = beat_valid_q;
  assign beat_last = beat_last_q;
  assign beat_pilot = beat_pilot_q;
  assign beat_data = beat_data_q;
  assign sec_pilot = sec_pilot_q;
  assign sec_data = sec_data_q;
  assign next_pilot_lfsr = next_pilot_q;
  assign next_data_lfsr = next_data_q;

endmodule
