module rb_sync_chk
  import rb_pkg::*;
  import rb_sync_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             set_taken,
    input logic                             pending,
    input logic            [      CH_W-1:0] pending_ch,
    input logic                             loop_valid,
    input logic                             loop_ready,
    input nco_update_t                      loop_update,
    input logic                             update_valid,
    input logic                             update_ready,
    input nco_update_t                      update_data,
    input logic                             record_valid,
    input logic                             record_ready,
    input logic                             record_last,
    input ring_id_t                         record_ring,
    input logic            [    BEAT_W-1:0] record_data,
    input logic                             sec_valid,
    input logic                             sec_ready,
    input logic            [      CH_W-1:0] sec_ch,
    input logic            [SEC_WORD_W-1:0] sec_word,
    input logic                             sec_resp_valid,
    input logic                             state_read,
    input logic                             state_write,
    input logic                             win_read,
    input logic                             win_write,
    input logic                             request_valid,
    // verilator lint_off UNUSEDSIGNAL
    input search_request_t                  request,
    // verilator lint_on UNUSEDSIGNAL
    input logic                             drop,
    input logic                             consume,
    input logic                             step_done,
    input logic                             release_update,
    input logic                             move_epoch,
    input logic                             move_sec,
    input logic                             move_step,
    input logic                             lock_step,
    input logic                             moving_after
);

  localparam int unsigned OfferCycles = 5;
  localparam int unsigned MaxRecords = 3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the loop answers a set before it takes the next request
  a_one_set_per_update :
  assert property (set_taken && pending |-> loop_valid && loop_ready);
  a_set_answered_in_kind :
  assert property (loop_valid && loop_ready && pending |-> loop_update.ch == pending_ch);

  // updates pass unchanged and in order
  nco_update_t taken_q;
  logic holding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) holding_q <= 1'b0;
    else if (loop_valid && loop_ready) holding_q <= 1'b1;
    else if (update_valid && update_ready) holding_q <= 1'b0;
    if (loop_valid && loop_ready) taken_q <= loop_update;
  end

  // the unit only changes the toggle and the deltas
  nco_update_t passed;
  nco_update_t taken_masked;

  always_comb begin
    passed = update_data;
    taken_masked = taken_q;
    passed.ctl.sync_toggle = 1'b0;
    passed.ctl.epoch_delta = '0;
    passed.ctl.sec_delta = '0;
    taken_masked.ctl.sync_toggle = 1'b0;
    taken_masked.ctl.epoch_delta = '0;
    taken_masked.ctl.sec_delta = '0;
  end

  a_update_unchanged :
  assert property (update_valid |-> holding_q && passed == taken_masked);
  a_no_delta_without_move :
  assert property (update_valid && update_data.ctl.sync_toggle == taken_q.ctl.sync_toggle |->
                   update_data.ctl.epoch_delta == taken_q.ctl.epoch_delta &&
                   update_data.ctl.sec_delta == taken_q.ctl.sec_delta);
  a_move_own_delta :
  assert property (update_valid && update_data.ctl.sync_toggle != taken_q.ctl.sync_toggle |->
                   update_data.ctl.sec_delta == '0 ||
                   update_data.ctl.epoch_delta == '0 &&
                   update_data.ctl.sec_delta[N_CODES-1:1] == '0);
  a_take_when_empty :
  assert property (loop_valid && loop_ready |-> !holding_q);
  a_update_hold :
  assert property (update_valid && !update_ready |=> update_valid && $stable(update_data));

  // the pipeline's figure: offered five cycles after the take, the state written then
  a_offer_latency :
  assert property (loop_valid && loop_ready |-> ##OfferCycles step_done && update_valid);
  a_state_port :
  assert property (!(state_read && state_write));
  a_release_accepted :
  assert property (release_update |-> !update_valid || update_ready);

  // symbol records: whole two-beat records, at most three an update
  logic beat_q;
  logic [1:0] records_q;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_q <= 1'b0;
    else if (record_valid && record_ready) beat_q <= !record_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || loop_valid && loop_ready) records_q <= '0;
    else if (record_valid && record_ready && record_last) records_q <= records_q + 1'b1;
  end

  a_record_hold :
  assert property (record_valid && !record_ready |=> record_valid && $stable(record_data));
  a_record_length :
  assert property (record_valid |-> record_last == beat_q);
  a_record_ring :
  assert property (record_valid |-> record_ring == RING_SYM);
  a_records_per_update :
  assert property (record_valid |-> records_q < 2'(MaxRecords));

  // one move at a time, never while one is pending
  a_one_move :
  assert property (update_valid |-> !(move_epoch && move_sec));
  a_no_move_while_pending :
  assert property (move_step || lock_step |-> !moving_after);

  // search engine: window port, requests and drops
  a_window_port :
  assert property (!(win_read && win_write));
  a_request_with_write :
  assert property (request_valid |-> win_write);
  a_request_window :
  assert property (request_valid |->
                   request.window != '0 && request.window[3:0] == '0 &&
                   request.window <= SEC_WIN_COUNT_W'(SEC_WIN_MAX) &&
                   request.len >= SEC_LEN_W'(2) && SEC_LEN_W'(request.first) < request.len);
  a_drop_alone :
  assert property (drop |-> !request_valid && !consume);

  // secondary memory reads of the engine
  logic [7:0] outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 8'(sec_valid && sec_ready) - 8'(sec_resp_valid);
    end
  end

  a_sec_read_hold :
  assert property (sec_valid && !sec_ready |=> sec_valid && $stable(sec_ch) && $stable(sec_word));
  a_sec_answer_expected :
  assert property (sec_resp_valid |-> outstanding_q != '0);

  // nothing offered or taken in reset
  a_idle_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !update_valid && !record_valid && !loop_ready);

endmodule
