module rb_comb
  import rb_pkg::*;
#(
    parameter int LANES = 8
) (
    input logic clk,
    input logic rst_n,
    rb_dump_if.comb dump[LANES],
    rb_disc_if.comb disc,
    rb_record_if.source record
);

  localparam int Slots = 4;
  localparam int SlotW = $clog2(Slots);
  localparam int LaneW = LANES > 1 ? $clog2(LANES) : 1;

  typedef struct packed {
    logic [SEQ_W-1:0]         seq;
    logic signed [DISC_W-1:0] code_disc;
    logic signed [DISC_W-1:0] pll_disc;
    logic signed [DISC_W-1:0] fll_disc;
    logic [15:0]              cn0;
    logic                     phase_lock;
    logic                     code_lock;
    logic                     prev_valid;
  } result_t;

  // lane ports
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_ready;
  dump_t lane_dump[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_valid[lane] = dump[lane].valid;
    assign lane_dump[lane]  = dump[lane].dump;
    assign dump[lane].ready = lane_ready[lane];
  end

  // slot ring
  // the slots stay a packed array, because synthesis takes an unpacked array of this size for a
  // memory and refuses it without a macro
  dump_t [Slots-1:0] slot_dump_q;
  result_t slot_result_q[Slots];
  logic [Slots-1:0] slot_done_q;
  logic [SlotW:0] write_ptr_q;
  logic [SlotW:0] read_ptr_q;
  logic slots_full;
  logic accept_block;

  assign slots_full = (write_ptr_q ^ read_ptr_q) == {1'b1, {SlotW{1'b0}}};

  // round-robin pick
  logic [LaneW-1:0] next_lane_q;
  logic [LaneW-1:0] pick;
  logic pick_valid;
  logic take;

  always_comb begin
    pick = next_lane_q;
    pick_valid = 1'b0;
    for (int offset = LANES - 1; offset >= 0; offset--) begin
      logic [LaneW:0] candidate;
      candidate = {1'b0, next_lane_q} + (LaneW + 1)'(offset);
      if (candidate >= (LaneW + 1)'(LANES)) candidate = candidate - (LaneW + 1)'(LANES);
      if (lane_valid[candidate[LaneW-1:0]]) begin
        pick = candidate[LaneW-1:0];
        pick_valid = 1'b1;
      end
    end
    take = pick_valid && !slots_full && !accept_block && rst_n;
    lane_ready = '0;
    lane_ready[pick] = take;
  end

  dump_t taken;
  assign taken = lane_dump[pick];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_lane_q <= '0;
    end else if (take) begin
      next_lane_q <= int'(pick) == LANES - 1 ? '0 : pick + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) slot_dump_q[write_ptr_q[SlotW-1:0]] <= taken;
  end

  // discriminators and detectors
  logic calc_valid;
  logic [SlotW-1:0] calc_slot;
  result_t calc_result;

  rb_comb_calc #(
      .SLOT_INDEX_W(SlotW)
  ) u_calc (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (take),
      .in_slot       (write_ptr_q[SlotW-1:0]),
      .in_ch         (taken.ch),
      .in_gen        (taken.gen),
      .in_split      (taken.split),
      .in_early      (taken.sums[0][TAP_E]),
      .in_prompt     (taken.sums[0][TAP_P]),
      .in_late       (taken.sums[0][TAP_L]),
      .in_cfg        (taken.cfg),
      .accept_block  (accept_block),
      .clear         (disc.clear),
      .clear_ch      (disc.clear_ch),
      .out_valid     (calc_valid),
      .out_slot      (calc_slot),
      .out_seq       (calc_result.seq),
      .out_code_disc (calc_result.code_disc),
      .out_pll_disc  (calc_result.pll_disc),
      .out_fll_disc  (calc_result.fll_disc),
      .out_cn0       (calc_result.cn0),
      .out_phase_lock(calc_result.phase_lock),
      .out_code_lock (calc_result.code_lock),
      .out_prev_valid(calc_result.prev_valid)
  );

  always_ff @(posedge clk) begin
    if (calc_valid) slot_result_q[calc_slot] <= calc_result;
  end

  // head slot out as record and discriminator set
  logic [SlotW-1:0] head;
  logic head_ready;
  logic [2:0] beat_q;
  logic record_sent_q;
  logic disc_sent_q;
  logic record_done;
  logic disc_done;
  logic release_slot;
  // verilator lint_off UNUSEDSIGNAL
  // the lane's code phase and secondary indices are not recorded
  dump_t head_dump;
  // verilator lint_on UNUSEDSIGNAL
  result_t head_result;
  rec_header_t header;
  logic [BEAT_W-1:0] beat_data;

  assign head = read_ptr_q[SlotW-1:0];
  assign head_ready = slot_done_q[head] && (write_ptr_q != read_ptr_q) && rst_n;
  assign head_dump = slot_dump_q[head];
  assign head_result = slot_result_q[head];

  always_comb begin
    header = '0;
    header.rec_type = REC_DUMP;
    header.ch = head_dump.ch;
    header.gen = head_dump.gen;
    header.length_beats = 4'(DUMP_BEATS);
    header.seq = head_result.seq;
    header.flags = {
      4'd0, head_dump.sync_applied, |head_dump.saturated, head_dump.overrun, head_dump.split
    };

    unique case (beat_q)
      3'd0: beat_data = {22'd0, head_dump.chunk, head_dump.offset, header};
      3'd1:
      beat_data = {
        head_dump.ctl.sc_offset,
        9'd0,
        head_dump.split,
        head_result.prev_valid,
        head_dump.ctl.mode,
        head_result.code_lock,
        head_result.phase_lock,
        head_result.cn0,
        16'd0,
        head_result.fll_disc,
        head_result.pll_disc,
        head_result.code_disc
      };
      3'd2: beat_data = {head_dump.sums[0][TAP_E], head_dump.sums[0][TAP_VE]};
      3'd3: beat_data = {head_dump.sums[0][TAP_L], head_dump.sums[0][TAP_P]};
      3'd4: beat_data = {head_dump.sums[0][TAP_DP], head_dump.sums[0][TAP_VL]};
      3'd5: beat_data = {head_dump.sums[1][TAP_E], head_dump.sums[1][TAP_VE]};
      3'd6: beat_data = {head_dump.sums[1][TAP_L], head_dump.sums[1][TAP_P]};
      default: beat_data = {head_dump.sums[1][TAP_DP], head_dump.sums[1][TAP_VL]};
    endcase
  end

  assign record.valid = head_ready && !record_sent_q;
  assign record.last  = beat_q == 3'(DUMP_BEATS - 1);
  assign record.ring  = RING_DUMP;
  assign record.data  = beat_data;

  always_comb begin
    disc.valid = head_ready && !disc_sent_q;
    disc.disc = '0;
    disc.disc.ch = head_dump.ch;
    disc.disc.gen = head_dump.gen;
    disc.disc.chunk = head_dump.chunk;
    disc.disc.offset = head_dump.offset;
    disc.disc.null_disc = head_dump.split;
    disc.disc.prev_valid = head_result.prev_valid;
    disc.disc.code_lock = head_result.code_lock;
    disc.disc.phase_lock = head_result.phase_lock;
    disc.disc.cn0 = head_result.cn0;
    disc.disc.sc_disc = '0;
    disc.disc.code_disc = head_result.code_disc;
    disc.disc.fll_disc = head_result.fll_disc;
    disc.disc.pll_disc = head_result.pll_disc;
    disc.disc.ctl = head_dump.ctl;
    disc.disc.cfg = head_dump.cfg;
  end

  assign record_done = record_sent_q || (record.valid && record.ready && record.last);
  assign disc_done = disc_sent_q || (disc.valid && disc.ready);
  assign release_slot = head_ready && record_done && disc_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      record_sent_q <= 1'b0;
      disc_sent_q <= 1'b0;
    end else begin
      if (record.valid && record.ready) beat_q <= record.last ? '0 : beat_q + 3'd1;
      if (release_slot) begin
        record_sent_q <= 1'b0;
        disc_sent_q   <= 1'b0;
      end else begin
        record_sent_q <= record_done;
        disc_sent_q   <= disc_done;
      end
    end
  end

  // slot pointers and completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      slot_done_q <= '0;
    end else begin
      if (take) write_ptr_q <= write_ptr_q + 1'b1;
      if (release_slot) read_ptr_q <= read_ptr_q + 1'b1;
      if (calc_valid) slot_done_q[calc_slot] <= 1'b1;
      if (release_slot) slot_done_q[head] <= 1'b0;
    end
  end

endmodule
