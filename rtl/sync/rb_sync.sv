module rb_sync
  import rb_pkg::*;
  import rb_sync_pkg::*;
#(
    parameter int unsigned CHANNELS = 80
) (
    input logic                                   clk,
    input logic                                   rst_n,
          rb_disc_if.monitor                      disc,
          rb_nco_update_if.sched                  loop_update,
          rb_nco_update_if.loop                   update,
          rb_record_if.source                     record,
          rb_sec_rd_if.sync                       sec_rd,
          rb_sym_if.source                        symbols,
    input logic                  [SYNC_TOL_W-1:0] tol_signed,
    input logic                  [SYNC_TOL_W-1:0] tol_magnitude
);

  // the state words stay in flops up to the wrapper's flop limit, else in 128-word macros
  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned StateDepth = CHANNELS * SYNC_STATE_W <= FlopBits ? CHANNELS :
      (CHANNELS + MacroDepth - 1) / MacroDepth * MacroDepth;
  localparam int unsigned StateAddrW = $clog2(StateDepth);
  localparam int unsigned ChannelW = CHANNELS > 1 ? $clog2(CHANNELS) : 1;

  // sets taken by the loop
  logic set_taken;
  logic update_taken;
  logic pending_q;
  sync_set_t pending_set_q;

  assign set_taken = disc.valid && disc.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (set_taken) begin
      pending_q <= 1'b1;
    end else if (update_taken) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (set_taken) begin
      pending_set_q <= '{
          ch: disc.disc.ch,
          gen: disc.disc.gen,
          index: {disc.disc.chunk, disc.disc.offset},
          split: disc.disc.split,
          sync_applied: disc.disc.sync_applied,
          settings: '{
              mode: disc.disc.sym.mode,
              len0: disc.disc.sym.len0,
              lobes: disc.disc.sym.lobes,
              out: disc.disc.sym.out,
              sec_search: disc.disc.sym.sec_search,
              len1: disc.disc.sym.len1,
              quad: disc.disc.sym.quad,
              bit_win: disc.disc.bit_win,
              sec_win: disc.disc.sec_win
          },
          data_en: disc.disc.data_en,
          data_idx: disc.disc.data_idx,
          int_len: disc.disc.int_len,
          sec_base: disc.disc.sec_base,
          sec_len: disc.disc.sec_len,
          sec_idx: disc.disc.sec_idx,
          four_quad: disc.disc.cfg.pll_type == PLL_FOUR_QUAD,
          sym_p: disc.disc.sym_p,
          sym_dp: disc.disc.sym_dp,
          sym_p0: disc.disc.sym_p0,
          sym_dp0: disc.disc.sym_dp0,
          sym_dp1: disc.disc.sym_dp1
      };
    end
  end

  // one update at a time, from its take to its release
  logic busy_q;
  logic read_q;
  logic offer_q;
  logic offering;
  logic update_sent_q;
  logic release_update;
  nco_update_t held_update_q;
  logic from_set_q;
  sync_set_t set_q;

  assign loop_update.ready = rst_n && !busy_q;
  assign update_taken = loop_update.valid && loop_update.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      read_q <= 1'b0;
    end else begin
      read_q <= update_taken;
      if (update_taken) busy_q <= 1'b1;
      else if (release_update) busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (update_taken) begin
      held_update_q <= loop_update.update;
      from_set_q <= pending_q;
      set_q <= pending_set_q;
    end
  end

  // per-channel state
  logic [(1<<ChannelW)-1:0] seen_q;
  logic [ChannelW-1:0] held_channel;
  logic ram_en;
  logic ram_we;
  logic [StateAddrW-1:0] ram_addr;
  logic [SYNC_STATE_W-1:0] ram_rdata;
  logic [SYNC_STATE_W-1:0] state_next_word;
  logic write_state;
  logic step_done;

  rb_ram_sp #(
      .DEPTH(StateDepth),
      .WIDTH(SYNC_STATE_W)
  ) u_state (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(state_next_word),
      .rdata(ram_rdata)
  );

  assign held_channel = ChannelW'(held_update_q.ch);
  assign ram_we = step_done && write_state;
  assign ram_en = update_taken || ram_we;
  assign ram_addr = ram_we ? StateAddrW'(held_update_q.ch) : StateAddrW'(loop_update.update.ch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (step_done && !from_set_q) begin
      seen_q[held_channel] <= 1'b1;
    end
  end

  // update pipeline and search engine
  logic win_read;
  logic win_write;
  logic win_buffer;
  logic [SEC_WIN_MAX-1:0] win_wdata;
  logic [SEC_WIN_MAX-1:0] win_rdata;
  logic result_lookup;
  logic result_valid;
  search_result_t result;
  logic request_valid;
  search_request_t request;
  logic drop;
  logic consume;
  logic move_epoch;
  logic [SYNC_POS_W-1:0] move_delta;
  logic move_sec;
  logic [SEC_IDX_W-1:0] move_hypothesis;
  sync_output_t out;
  logic out_finished;

  rb_sync_step u_step (
      .clk            (clk),
      .rst_n          (rst_n),
      .read           (read_q),
      .from_set       (from_set_q),
      .update_ch      (held_update_q.ch),
      .update_gen     (held_update_q.gen),
      .set            (set_q),
      .seen           (seen_q[held_channel]),
      .state_word     (ram_rdata),
      .win_read       (win_read),
      .win_write      (win_write),
      .win_buffer     (win_buffer),
      .win_wdata      (win_wdata),
      .win_rdata      (win_rdata),
      .result_lookup  (result_lookup),
      .result_valid   (result_valid),
      .result         (result),
      .request_valid  (request_valid),
      .request        (request),
      .drop           (drop),
      .consume        (consume),
      .done           (step_done),
      .write_state    (write_state),
      .state_next_word(state_next_word),
      .move_epoch     (move_epoch),
      .move_delta     (move_delta),
      .move_sec       (move_sec),
      .move_hypothesis(move_hypothesis),
      .out            (out)
  );

  rb_sync_search #(
      .CHANNELS(CHANNELS)
  ) u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .win_en         (win_read || win_write),
      .win_we         (win_write),
      .win_ch         (held_update_q.ch),
      .win_buffer     (win_buffer),
      .win_wdata      (win_wdata),
      .win_rdata      (win_rdata),
      .request_valid  (request_valid),
      .request        (request),
      .drop_valid     (drop),
      .drop_ch        (held_update_q.ch),
      .result_ch_valid(result_lookup),
      .result_ch      (held_update_q.ch),
      .result_valid   (result_valid),
      .result         (result),
      .consume_valid  (consume),
      .consume_ch     (held_update_q.ch),
      .tol_signed     (tol_signed),
      .tol_magnitude  (tol_magnitude),
      .sec_rd         (sec_rd)
  );

  rb_sync_out u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (step_done),
      .out     (out),
      .finished(out_finished),
      .record  (record),
      .symbols (symbols)
  );

  // update, records and link items offered together
  logic update_done;

  assign offering = step_done || offer_q;
  assign update.valid = rst_n && offering && !update_sent_q;
  assign update_done = update_sent_q || update.valid && update.ready;
  assign release_update = offering && update_done && out_finished;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      update_sent_q <= 1'b0;
    end else begin
      offer_q <= offering && !release_update;
      update_sent_q <= update_done && !release_update;
    end
  end

  // a move carries only its own delta, because the loop repeats the last move's deltas
  always_comb begin
    update.update = held_update_q;
    if (move_epoch) begin
      update.update.ctl.sync_toggle = !held_update_q.ctl.sync_toggle;
      update.update.ctl.epoch_delta = EPOCH_W'(move_delta);
      update.update.ctl.sec_delta   = '0;
    end
    if (move_sec) begin
      update.update.ctl.sync_toggle = !held_update_q.ctl.sync_toggle;
      update.update.ctl.epoch_delta = '0;
      update.update.ctl.sec_delta = '0;
      update.update.ctl.sec_delta[CODE_LOBE0_PILOT] = SEC_LEN_W'(move_hypothesis);
    end
  end

endmodule
