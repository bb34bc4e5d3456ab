module rb_host_ring
  import rb_pkg::*;
#(
    parameter int unsigned FIFO_BEATS  = 256,
    parameter int unsigned OUTSTANDING = 4,
    parameter int unsigned INDEX_W     = 28
) (
    input logic clk,
    input logic rst_n,

    // record beats
    input logic              in_valid,
    input logic              in_last,
    input logic              in_ring_match,
    input logic [BEAT_W-1:0] in_data,

    // configuration
    input logic                        cfg_enable,
    input logic [      AXI_ADDR_W-1:0] cfg_base,
    input logic [RING_SIZE_LOG2_W-1:0] cfg_size_log2,
    input logic [         INDEX_W-1:0] cfg_rd_index,
    input logic                        cfg_reset,
    input logic                        rearm,

    // burst issue
    output logic                     burst_ready,
    output logic [   AXI_ADDR_W-1:0] burst_addr,
    output logic [BURST_BEATS_W-1:0] burst_beats,
    input  logic                     grant,

    // beat reads for the write channel
    input  logic              read_req,
    output logic              read_ack,
    output logic [BEAT_W-1:0] read_data,

    // write responses of this ring
    input logic      resp_valid,
    input axi_resp_t resp,

    // status
    output logic      [      INDEX_W-1:0] wr_index,
    output logic                          stopped,
    output axi_resp_t                     stop_resp,
    output logic                          busy,
    output logic      [EVENT_COUNT_W-1:0] drop_count,
    output logic      [EVENT_COUNT_W-1:0] record_count,
    output logic                          advance_event,
    output logic                          drop_event,
    output logic                          error_event
);

  localparam int unsigned PtrW = $clog2(FIFO_BEATS) + 1;
  localparam int unsigned BankDepth = FIFO_BEATS / 2;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned RecordSlots = FIFO_BEATS / 4;
  localparam int unsigned SlotPtrW = $clog2(RecordSlots) + 1;
  localparam int unsigned OutPtrW = $clog2(OUTSTANDING) + 1;
  localparam int unsigned HoldCycles = 4;
  localparam int unsigned PageBeats = 256;
  localparam int unsigned PageBeatW = $clog2(PageBeats);
  localparam int unsigned PageEndW = PageBeatW + 1;
  localparam int unsigned SumW = BURST_BEATS_W + 1;
  localparam int unsigned DropIncW = BURST_BEATS_W + 1;
  localparam int unsigned HoldW = $clog2(HoldCycles) + 1;
  localparam int unsigned AddrPadW = AXI_ADDR_W - INDEX_W - BEAT_OFFSET_W;

  // beat storage pointers
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] occupancy;
  logic [PtrW-1:0] free_beats;

  assign occupancy  = write_ptr_q - read_ptr_q;
  assign free_beats = PtrW'(FIFO_BEATS) - occupancy;

  // record lengths of whole records
  logic [BURST_BEATS_W-1:0] length_mem_q[RecordSlots];
  logic [SlotPtrW-1:0] length_head_q;
  logic [SlotPtrW-1:0] length_tail_q;
  logic [SlotPtrW-1:0] length_count;
  logic head_valid;
  logic [BURST_BEATS_W-1:0] head_length;

  assign length_count = length_tail_q - length_head_q;
  assign head_valid   = length_count != '0;
  assign head_length  = length_mem_q[length_head_q[SlotPtrW-2:0]];

  // record admission
  // verilator lint_off UNUSEDSIGNAL
  // admission looks only at the length field
  rec_header_t header;
  // verilator lint_on UNUSEDSIGNAL
  logic in_active_q;
  logic in_keep_q;
  logic [BURST_BEATS_W-1:0] in_count_q;
  logic first_beat;
  logic admit;
  logic keep_beat;
  logic store_beat;
  logic length_push;
  logic input_drop;

  assign header = rec_header_t'(in_data[$bits(rec_header_t)-1:0]);
  assign first_beat = in_valid && !in_active_q;
  assign admit = first_beat && in_ring_match && header.length_beats != '0 &&
      free_beats >= PtrW'(header.length_beats) && length_count < SlotPtrW'(RecordSlots);
  assign keep_beat = in_valid && (first_beat ? admit : in_keep_q);
  assign store_beat = keep_beat && occupancy < PtrW'(FIFO_BEATS);
  assign length_push = keep_beat && in_last;
  assign input_drop = first_beat && !admit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_active_q <= 1'b0;
      in_keep_q   <= 1'b0;
      in_count_q  <= '0;
    end else if (in_valid) begin
      if (in_last) begin
        in_active_q <= 1'b0;
        in_count_q  <= '0;
      end else begin
        in_active_q <= 1'b1;
        if (first_beat) in_keep_q <= admit;
        if (store_beat) in_count_q <= in_count_q + BURST_BEATS_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (length_push)
      length_mem_q[length_tail_q[SlotPtrW-2:0]] <= in_count_q + BURST_BEATS_W'(store_beat);
  end

  // burst builder state
  logic [INDEX_W-1:0] distance_q;
  logic [INDEX_W-1:0] free_q;
  logic [BURST_BEATS_W-1:0] pend_beats_q;
  logic [BURST_BEATS_W-1:0] pend_records_q;
  logic ready_q;
  logic [HoldW-1:0] holdoff_q;
  logic [INDEX_W-1:0] issue_q;
  logic [INDEX_W-1:0] wr_index_q;
  logic [INDEX_W-1:0] mask_q;
  logic [PtrW-1:0] unread_q;
  logic active;
  logic [SumW-1:0] sum_beats;
  logic [PageEndW-1:0] page_end;
  logic fits;
  logic page_cross;
  logic pop;
  logic skip;
  logic [BURST_BEATS_W-1:0] skip_beats;
  logic [BURST_BEATS_W-1:0] build_drop;
  logic take_burst;

  assign active = cfg_enable && !stopped;
  assign sum_beats = SumW'(pend_beats_q) + SumW'(head_length);
  assign page_end = PageEndW'(issue_q[PageBeatW-1:0]) + PageEndW'(sum_beats);
  assign fits = sum_beats <= SumW'(AXI_MAX_BEATS) && page_end <= PageEndW'(PageBeats) &&
      INDEX_W'(sum_beats) <= free_q && holdoff_q == '0;
  assign page_cross =
      PageEndW'(issue_q[PageBeatW-1:0]) + PageEndW'(head_length) > PageEndW'(PageBeats);
  assign take_burst = grant && burst_ready;

  always_comb begin
    pop = 1'b0;
    skip = 1'b0;
    skip_beats = '0;
    build_drop = '0;
    if (!active) begin
      if (unread_q == '0) begin
        if (pend_beats_q != '0) begin
          skip = 1'b1;
          skip_beats = pend_beats_q;
          build_drop = pend_records_q;
        end else if (head_valid) begin
          pop = 1'b1;
          skip = 1'b1;
          skip_beats = head_length;
          build_drop = BURST_BEATS_W'(1);
        end
      end
    end else if (!ready_q) begin
      if (head_valid && fits) begin
        pop = 1'b1;
      end else if (head_valid && pend_beats_q == '0 && page_cross && unread_q == '0) begin
        // a record that crosses a 4 KB page on its own cannot be written
        pop = 1'b1;
        skip = 1'b1;
        skip_beats = head_length;
        build_drop = BURST_BEATS_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_beats_q <= '0;
      pend_records_q <= '0;
      ready_q <= 1'b0;
      holdoff_q <= '0;
    end else begin
      if (holdoff_q != '0) holdoff_q <= holdoff_q - HoldW'(1);

      if (!active) begin
        if (skip && pend_beats_q != '0) begin
          pend_beats_q   <= '0;
          pend_records_q <= '0;
        end
        ready_q <= 1'b0;
      end else if (!ready_q) begin
        if (pop && !skip) begin
          pend_beats_q   <= sum_beats[BURST_BEATS_W-1:0];
          pend_records_q <= pend_records_q + BURST_BEATS_W'(1);
        end else if (!pop && pend_beats_q != '0 && holdoff_q == '0) begin
          ready_q   <= 1'b1;
          holdoff_q <= HoldW'(HoldCycles);
        end
      end else if (take_burst) begin
        pend_beats_q <= '0;
        pend_records_q <= '0;
        ready_q <= 1'b0;
        holdoff_q <= HoldW'(HoldCycles);
      end
    end
  end

  // record length fifo pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      length_head_q <= '0;
      length_tail_q <= '0;
    end else begin
      if (length_push) length_tail_q <= length_tail_q + SlotPtrW'(1);
      if (pop) length_head_q <= length_head_q + SlotPtrW'(1);
    end
  end

  // ring space
  logic [AXI_ADDR_W-1:0] addr_q;
  logic [AXI_ADDR_W-1:0] byte_mask;

  assign byte_mask = {{AddrPadW{1'b0}}, mask_q, {BEAT_OFFSET_W{1'b1}}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '0;
      distance_q <= '0;
      free_q <= '0;
      addr_q <= '0;
    end else begin
      mask_q <= ~({INDEX_W{1'b1}} << (cfg_size_log2 - RING_SIZE_LOG2_W'(BEAT_OFFSET_W)));
      distance_q <= cfg_rd_index - issue_q;
      free_q <= (distance_q - INDEX_W'(1)) & mask_q;
      addr_q <= (cfg_base & ~byte_mask) | {{AddrPadW{1'b0}}, issue_q, BEAT_OFFSET_W'(0)};
    end
  end

  // outstanding bursts
  logic [BURST_BEATS_W-1:0] out_records_q[OUTSTANDING];
  logic [BURST_BEATS_W-1:0] out_beats_q[OUTSTANDING];
  logic [OutPtrW-1:0] out_head_q;
  logic [OutPtrW-1:0] out_tail_q;
  logic [OutPtrW-1:0] out_count;
  logic [BURST_BEATS_W-1:0] head_records;
  logic [BURST_BEATS_W-1:0] head_beats;

  assign out_count = out_tail_q - out_head_q;
  assign head_records = out_records_q[out_head_q[OutPtrW-2:0]];
  assign head_beats = out_beats_q[out_head_q[OutPtrW-2:0]];

  assign burst_ready = active && ready_q && holdoff_q == '0 && out_count < OutPtrW'(OUTSTANDING);
  assign burst_addr = addr_q;
  assign burst_beats = pend_beats_q;

  always_ff @(posedge clk) begin
    if (take_burst) begin
      out_records_q[out_tail_q[OutPtrW-2:0]] <= pend_records_q;
      out_beats_q[out_tail_q[OutPtrW-2:0]]   <= pend_beats_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_head_q <= '0;
      out_tail_q <= '0;
    end else begin
      if (take_burst) out_tail_q <= out_tail_q + OutPtrW'(1);
      if (resp_valid) out_head_q <= out_head_q + OutPtrW'(1);
    end
  end

  // responses and write index
  logic stopped_q;
  axi_resp_t stop_resp_q;
  logic [BURST_BEATS_W-1:0] resp_drop;
  logic [BURST_BEATS_W-1:0] delivered;
  logic resp_error;

  assign resp_error = resp_valid && !stopped_q && resp[AXI_RESP_ERROR_BIT];
  assign resp_drop  = (resp_valid && (stopped_q || resp[AXI_RESP_ERROR_BIT])) ? head_records : '0;
  assign delivered  = (resp_valid && !stopped_q && !resp[AXI_RESP_ERROR_BIT]) ? head_records : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
      stop_resp_q <= AXI_OKAY;
      issue_q <= '0;
      wr_index_q <= '0;
    end else begin
      if (cfg_reset) begin
        issue_q <= '0;
        wr_index_q <= '0;
      end else if (rearm && stopped_q && out_count == '0) begin
        stopped_q <= 1'b0;
        stop_resp_q <= AXI_OKAY;
        issue_q <= wr_index_q;
      end else begin
        if (take_burst) issue_q <= (issue_q + INDEX_W'(pend_beats_q)) & mask_q;
        if (resp_error) begin
          stopped_q   <= 1'b1;
          stop_resp_q <= resp;
        end else if (delivered != '0) begin
          wr_index_q <= (wr_index_q + INDEX_W'(head_beats)) & mask_q;
        end
      end
    end
  end

  // counters
  logic [DropIncW-1:0] drop_inc_q;
  logic [BURST_BEATS_W-1:0] deliver_inc_q;
  logic [EVENT_COUNT_W-1:0] drop_count_q;
  logic [EVENT_COUNT_W-1:0] record_count_q;
  logic error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_inc_q <= '0;
      deliver_inc_q <= '0;
      drop_count_q <= '0;
      record_count_q <= '0;
      error_q <= 1'b0;
    end else begin
      drop_inc_q <= DropIncW'(input_drop) + DropIncW'(build_drop) + DropIncW'(resp_drop);
      deliver_inc_q <= delivered;
      drop_count_q <= drop_count_q + EVENT_COUNT_W'(drop_inc_q);
      record_count_q <= record_count_q + EVENT_COUNT_W'(deliver_inc_q);
      error_q <= resp_error;
    end
  end

  assign wr_index = wr_index_q;
  assign stopped = stopped_q;
  assign stop_resp = stop_resp_q;
  assign busy = out_count != '0;
  assign drop_count = drop_count_q;
  assign record_count = record_count_q;
  assign advance_event = deliver_inc_q != '0;
  assign drop_event = drop_inc_q != '0;
  assign error_event = error_q;

  // unread beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unread_q <= '0;
    end else begin
      unread_q <= unread_q + (take_burst ? PtrW'(pend_beats_q) : '0) - PtrW'(read_ack);
    end
  end

  // beat storage in two banks, the write always wins a bank
  logic write_bank;
  logic read_bank;
  logic read_bank_q;
  logic [BEAT_W-1:0] bank_rdata[2];

  assign write_bank = write_ptr_q[0];
  assign read_bank  = read_ptr_q[0];
  assign read_ack   = read_req && !(store_beat && write_bank == read_bank);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = store_beat && write_bank == 1'(bank);
    assign bank_read  = read_ack && read_bank == 1'(bank);

    rb_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(BEAT_W)
    ) u_bank (
        .clk  (clk),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_write ? write_ptr_q[BankAddrW:1] : read_ptr_q[BankAddrW:1]),
        .wdata(in_data),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_bank_q <= 1'b0;
    end else if (read_ack) begin
      read_bank_q <= read_bank;
    end
  end

  assign read_data = bank_rdata[read_bank_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (store_beat) write_ptr_q <= write_ptr_q + PtrW'(1);
      if (read_ack) read_ptr_q <= read_ptr_q + PtrW'(1);
      else if (skip) read_ptr_q <= read_ptr_q + PtrW'(skip_beats);
    end
  end

endmodule
