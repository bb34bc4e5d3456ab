module rb_code
  import rb_pkg::*;
#(
    parameter int LANES    = 8,
    parameter int CHANNELS = 80
) (
    input logic             clk,
    input logic             rst_n,
          rb_chip_if.code   chip  [LANES+1],
          rb_mem_wr_if.code mem_wr,
          rb_sec_rd_if.code sec_rd
);

  localparam int ChipPorts = LANES + 1;
  localparam int WordAddrWidth = CODE_ADDR_W - $clog2(CODE_WORD_W);
  localparam int BankWidth = $clog2(CODE_BANKS);
  localparam int RowWidth = WordAddrWidth - BankWidth;
  localparam int RowsPerBank = 1 << RowWidth;
  localparam int SlotDepth = 1 << SLOT_W;
  localparam int SecWordWidth = CH_W + SEC_WORD_W;
  localparam int SecWords = CHANNELS * SEC_BITS / CODE_WORD_W;
  // secondary memory depth rounded to whole 256-word macros, or one 64-word macro
  localparam int SecDepth = SecWords <= 64 ? 64 : (SecWords + 255) / 256 * 256;
  localparam int SecAddrWidth = $clog2(SecDepth);
  localparam int RequestWidth = CH_W + 2 * SLOT_W + 1 + 2 * CHIP_IDX_W + CHIP_BEATS_W + 2 * $bits(
      lfsr_state_t
  ) + 4 * SEC_IDX_W + 2 * SEC_LEN_W;
  localparam int HostRequestWidth = $bits(mem_target_t) + WINDOW_ADDR_W + CODE_WORD_W;

  // verilator lint_off UNUSEDSIGNAL
  // checker handshake copies
  logic        [       ChipPorts-1:0]                    port_req_valid;
  logic        [       ChipPorts-1:0]                    port_req_ready;
  logic        [       ChipPorts-1:0]                    port_beat_valid;
  logic        [       ChipPorts-1:0]                    port_beat_last;
  logic        [       ChipPorts-1:0][ CHIP_BEATS_W-1:0] port_req_beats;
  logic        [       ChipPorts-1:0][ RequestWidth-1:0] port_req_payload;
  logic                                                  host_request_valid;
  logic                                                  host_request_ready;
  logic        [HostRequestWidth-1:0]                    host_request;
  // verilator lint_on UNUSEDSIGNAL
  logic        [       ChipPorts-1:0]                    slot_request;
  logic        [       ChipPorts-1:0][       SLOT_W-1:0] slot_request_addr;
  logic        [       ChipPorts-1:0]                    slot_grant;
  logic        [       ChipPorts-1:0]                    sec_request;
  logic        [       ChipPorts-1:0][ SecWordWidth-1:0] sec_request_word;
  logic        [       ChipPorts-1:0][   CODE_BIT_W-1:0] sec_request_offset;
  logic        [       ChipPorts-1:0]                    sec_grant;
  logic        [       ChipPorts-1:0]                    code_request;
  logic        [       ChipPorts-1:0][WordAddrWidth-1:0] code_request_word;
  logic        [       ChipPorts-1:0]                    code_grant;
  logic        [       ChipPorts-1:0][  CODE_WORD_W-1:0] code_fill;

  // host write holding register
  logic                                                  active_q;
  logic                                                  open_ports;
  logic                                                  host_valid_q;
  mem_target_t                                           host_target_q;
  logic        [   WINDOW_ADDR_W-1:0]                    host_addr_q;
  logic        [     CODE_WORD_W-1:0]                    host_data_q;
  logic        [     CODE_WORD_W-1:0]                    write_data_q;
  logic                                                  host_code;
  logic                                                  host_slot;
  logic                                                  host_sec;

  // memories
  logic        [      CODE_BANKS-1:0][    ChipPorts-1:0] bank_request;
  logic        [      CODE_BANKS-1:0][    ChipPorts-1:0] bank_grant;
  logic        [      CODE_BANKS-1:0]                    bank_host;
  logic        [      CODE_BANKS-1:0]                    bank_en_q;
  logic        [      CODE_BANKS-1:0]                    bank_we_q;
  logic        [      CODE_BANKS-1:0][     RowWidth-1:0] bank_addr_q;
  logic        [     CODE_WORD_W-1:0]                    bank_rdata         [CODE_BANKS];
  logic        [       ChipPorts-1:0][    BankWidth-1:0] fill_bank_d1_q;
  logic        [       ChipPorts-1:0][    BankWidth-1:0] fill_bank_d2_q;

  logic                                                  slot_en_q;
  logic                                                  slot_we_q;
  logic        [          SLOT_W-1:0]                    slot_addr_q;
  // verilator lint_off UNUSEDSIGNAL
  // slot descriptors, low bits
  logic        [     CODE_WORD_W-1:0]                    slot_rdata;
  // verilator lint_on UNUSEDSIGNAL

  logic                                                  sec_en_q;
  logic                                                  sec_we_q;
  logic        [    SecAddrWidth-1:0]                    sec_addr_q;
  logic        [      CODE_BIT_W-1:0]                    sec_offset_d1_q;
  logic        [      CODE_BIT_W-1:0]                    sec_offset_d2_q;
  logic        [     CODE_WORD_W-1:0]                    sec_rdata;
  logic                                                  sec_bit;

  always_ff @(posedge clk) begin
    if (!rst_n) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // ports are closed from the first cycle of a reset, before any flop is cleared
  assign open_ports   = rst_n && active_q;

  // host writes, one cycle later
  assign mem_wr.ready = open_ports && !host_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_valid_q <= 1'b0;
    end else begin
      host_valid_q <= mem_wr.valid && mem_wr.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_wr.valid && mem_wr.ready) begin
      host_target_q <= mem_wr.target;
      host_addr_q   <= mem_wr.addr;
      host_data_q   <= mem_wr.data;
    end
    if (host_valid_q) write_data_q <= host_data_q;
  end

  assign host_request_valid = mem_wr.valid;
  assign host_request_ready = mem_wr.ready;
  assign host_request = {mem_wr.target, mem_wr.addr, mem_wr.data};

  assign host_code = host_valid_q && host_target_q == MEM_CODE_RAM;
  assign host_slot = host_valid_q && host_target_q == MEM_SLOT;
  assign host_sec = host_valid_q && host_target_q == MEM_SECONDARY &&
      int'(host_addr_q[SecWordWidth-1:0]) < SecWords;

  // chip ports
  for (genvar port = 0; port < ChipPorts; port++) begin : g_port
    assign port_req_valid[port] = chip[port].req_valid;
    assign port_req_ready[port] = chip[port].req_ready;
    assign port_req_beats[port] = chip[port].req_beats;
    assign port_beat_valid[port] = chip[port].beat_valid;
    assign port_beat_last[port] = chip[port].beat_last;
    assign port_req_payload[port] = {
      chip[port].req_ch,
      chip[port].req_pilot_slot,
      chip[port].req_data_slot,
      chip[port].req_data_en,
      chip[port].req_start,
      chip[port].req_beats,
      chip[port].req_pilot_lfsr,
      chip[port].req_data_lfsr,
      chip[port].req_capture,
      chip[port].req_pilot_sec_base,
      chip[port].req_pilot_sec_len,
      chip[port].req_pilot_sec_idx,
      chip[port].req_data_sec_base,
      chip[port].req_data_sec_len,
      chip[port].req_data_sec_idx
    };

    rb_code_port u_port (
        .clk               (clk),
        .rst_n             (rst_n),
        .active            (open_ports),
        .req_valid         (chip[port].req_valid),
        .req_ready         (chip[port].req_ready),
        .req_ch            (chip[port].req_ch),
        .req_pilot_slot    (chip[port].req_pilot_slot),
        .req_data_slot     (chip[port].req_data_slot),
        .req_data_en       (chip[port].req_data_en),
        .req_start         (chip[port].req_start),
        .req_beats         (chip[port].req_beats),
        .req_pilot_lfsr    (chip[port].req_pilot_lfsr),
        .req_data_lfsr     (chip[port].req_data_lfsr),
        .req_capture       (chip[port].req_capture),
        .req_pilot_sec_base(chip[port].req_pilot_sec_base),
        .req_pilot_sec_len (chip[port].req_pilot_sec_len),
        .req_pilot_sec_idx (chip[port].req_pilot_sec_idx),
        .req_data_sec_base (chip[port].req_data_sec_base),
        .req_data_sec_len  (chip[port].req_data_sec_len),
        .req_data_sec_idx  (chip[port].req_data_sec_idx),
        .beat_valid        (chip[port].beat_valid),
        .beat_last         (chip[port].beat_last),
        .beat_pilot        (chip[port].beat_pilot),
        .beat_data         (chip[port].beat_data),
        .sec_pilot         (chip[port].sec_pilot),
        .sec_data          (chip[port].sec_data),
        .next_pilot_lfsr   (chip[port].next_pilot_lfsr),
        .next_data_lfsr    (chip[port].next_data_lfsr),
        .slot_req          (slot_request[port]),
        .slot_addr         (slot_request_addr[port]),
        .slot_grant        (slot_grant[port]),
        .slot_rdata        (code_slot_t'(slot_rdata[$bits(code_slot_t)-1:0])),
        .sec_req           (sec_request[port]),
        .sec_word          (sec_request_word[port]),
        .sec_offset        (sec_request_offset[port]),
        .sec_grant         (sec_grant[port]),
        .sec_rdata         (sec_bit),
        .code_req          (code_request[port]),
        .code_word         (code_request_word[port]),
        .code_grant        (code_grant[port]),
        .code_fill         (code_fill[port])
    );
  end

  // code RAM banks
  for (genvar bank = 0; bank < CODE_BANKS; bank++) begin : g_bank
    assign bank_host[bank] = host_code && host_addr_q[BankWidth-1:0] == BankWidth'(bank);

    for (genvar port = 0; port < ChipPorts; port++) begin : g_request
      assign bank_request[bank][port] = code_request[port] &&
          code_request_word[port][BankWidth-1:0] == BankWidth'(bank);
    end

    rb_code_arb #(
        .REQUESTERS(ChipPorts)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .hold   (bank_host[bank]),
        .request(bank_request[bank]),
        .grant  (bank_grant[bank])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_en_q[bank] <= 1'b0;
        bank_we_q[bank] <= 1'b0;
      end else begin
        bank_en_q[bank] <= bank_host[bank] || |bank_grant[bank];
        bank_we_q[bank] <= bank_host[bank];
      end
    end

    always_ff @(posedge clk) begin
      logic [RowWidth-1:0] row;
      row = '0;
      for (int port = 0; port < ChipPorts; port++) begin
        if (bank_grant[bank][port]) row = row | code_request_word[port][WordAddrWidth-1:BankWidth];
      end
      bank_addr_q[bank] <= bank_host[bank] ? host_addr_q[WordAddrWidth-1:BankWidth] : row;
    end

    rb_ram_sp #(
        .DEPTH(RowsPerBank),
        .WIDTH(CODE_WORD_W)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en_q[bank]),
        .we   (bank_we_q[bank]),
        .addr (bank_addr_q[bank]),
        .wdata(write_data_q),
        .rdata(bank_rdata[bank])
    );
  end

  // read data return
  for (genvar port = 0; port < ChipPorts; port++) begin : g_fill
    always_comb begin
      code_grant[port] = 1'b0;
      for (int bank = 0; bank < CODE_BANKS; bank++) begin
        code_grant[port] = code_grant[port] | bank_grant[bank][port];
      end
    end

    always_ff @(posedge clk) begin
      fill_bank_d1_q[port] <= code_request_word[port][BankWidth-1:0];
      fill_bank_d2_q[port] <= fill_bank_d1_q[port];
    end

    assign code_fill[port] = bank_rdata[fill_bank_d2_q[port]];
  end

  // slot descriptors
  rb_code_arb #(
      .REQUESTERS(ChipPorts)
  ) u_slot_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .hold   (host_slot),
      .request(slot_request),
      .grant  (slot_grant)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_en_q <= 1'b0;
      slot_we_q <= 1'b0;
    end else begin
      slot_en_q <= host_slot || |slot_grant;
      slot_we_q <= host_slot;
    end
  end

  always_ff @(posedge clk) begin
    logic [SLOT_W-1:0] addr;
    addr = '0;
    for (int port = 0; port < ChipPorts; port++) begin
      if (slot_grant[port]) addr = addr | slot_request_addr[port];
    end
    slot_addr_q <= host_slot ? host_addr_q[SLOT_W-1:0] : addr;
  end

  rb_ram_sp #(
      .DEPTH(SlotDepth),
      .WIDTH(CODE_WORD_W)
  ) u_slots (
      .clk  (clk),
      .en   (slot_en_q),
      .we   (slot_we_q),
      .addr (slot_addr_q),
      .wdata(write_data_q),
      .rdata(slot_rdata)
  );

  // secondary memory
  rb_code_arb #(
      .REQUESTERS(ChipPorts)
  ) u_sec_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .hold   (host_sec),
      .request(sec_request),
      .grant  (sec_grant)
  );

  // the synchronization unit's word reads take the cycles that no lane, acquisition or host uses
  logic sync_take;
  logic sync_d1_q;
  logic sync_d2_q;

  assign sec_rd.ready = open_ports && !host_sec && !(|sec_request);
  assign sync_take = sec_rd.valid && sec_rd.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sec_en_q  <= 1'b0;
      sec_we_q  <= 1'b0;
      sync_d1_q <= 1'b0;
      sync_d2_q <= 1'b0;
    end else begin
      sec_en_q  <= host_sec || |sec_grant || sync_take;
      sec_we_q  <= host_sec;
      sync_d1_q <= sync_take;
      sync_d2_q <= sync_d1_q;
    end
  end

  assign sec_rd.resp_valid = sync_d2_q;
  assign sec_rd.resp_data  = sec_rdata;

  always_ff @(posedge clk) begin
    logic [SecWordWidth-1:0] word;
    logic [  CODE_BIT_W-1:0] offset;
    word   = '0;
    offset = '0;
    for (int port = 0; port < ChipPorts; port++) begin
      if (sec_grant[port]) begin
        word   = word | sec_request_word[port];
        offset = offset | sec_request_offset[port];
      end
    end
    if (host_sec) sec_addr_q <= SecAddrWidth'(host_addr_q[SecWordWidth-1:0]);
    else if (sync_take) sec_addr_q <= SecAddrWidth'({sec_rd.ch, sec_rd.word});
    else sec_addr_q <= SecAddrWidth'(word);
    sec_offset_d1_q <= offset;
    sec_offset_d2_q <= sec_offset_d1_q;
  end

  rb_ram_sp #(
      .DEPTH(SecDepth),
      .WIDTH(CODE_WORD_W)
  ) u_secondary (
      .clk  (clk),
      .en   (sec_en_q),
      .we   (sec_we_q),
      .addr (sec_addr_q),
      .wdata(write_data_q),
      .rdata(sec_rdata)
  );

  assign sec_bit = sec_rdata[sec_offset_d2_q];

endmodule
