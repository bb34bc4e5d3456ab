module rb_sync_search_chk
  import rb_pkg::*;
  import rb_sync_pkg::*;
#(
    parameter int unsigned CHANNELS = 80
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  win_en,
    input logic                                  win_we,
    input logic            [           CH_W-1:0] win_ch,
    input logic                                  win_buffer,
    input logic                                  window_read,
    input logic                                  window_done,
    input logic                                  request_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the fields that the checks read
    input search_request_t                       request,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                  drop_valid,
    input logic            [           CH_W-1:0] drop_ch,
    input logic                                  result_ch_valid,
    input logic            [           CH_W-1:0] result_ch,
    input logic                                  result_valid,
    input logic                                  consume_valid,
    input logic            [           CH_W-1:0] consume_ch,
    input logic                                  sec_valid,
    input logic                                  sec_ready,
    input logic            [           CH_W-1:0] sec_ch,
    input logic            [     SEC_WORD_W-1:0] sec_word,
    input logic                                  sec_resp_valid,
    input logic            [       CHANNELS-1:0] queued,
    input logic            [       CHANNELS-1:0] held,
    input logic            [       CHANNELS-1:0] grant,
    input logic            [           CH_W-1:0] grant_ch,
    input logic                                  take,
    input logic                                  busy,
    input logic                                  scoring,
    input logic            [           CH_W-1:0] search_ch,
    input logic                                  search_buffer,
    input logic            [SEC_WIN_COUNT_W-1:0] search_window,
    input logic            [      SEC_LEN_W-1:0] search_len,
    input logic                                  score_start,
    input logic                                  score_done,
    input logic                                  score_lock,
    input logic            [      SEC_IDX_W-1:0] score_hypothesis,
    input logic            [    SEC_SCORE_W-1:0] score_best,
    input logic            [    SEC_SCORE_W-1:0] score_second,
    input logic                                  write_pending,
    input logic                                  write_now,
    input logic            [           CH_W-1:0] write_ch
);

  localparam int MaxSearchCycles = SEC_BITS + SEC_WIN_MAX + 16;

  default clocking cb @(posedge clk);
  endclocking

  function automatic logic channel_bit(input logic [CHANNELS-1:0] flags, input logic [CH_W-1:0] ch);
    return |(flags & (CHANNELS'(1) << ch));
  endfunction

  default disable iff (!rst_n);

  // requests as the pipeline forms them
  a_request_channel :
  assert property (request_valid |-> 32'(request.ch) < CHANNELS);
  a_request_window :
  assert property (request_valid |-> request.window >= SEC_WIN_COUNT_W'(SEC_WIN_UNIT) &&
                   request.window <= SEC_WIN_COUNT_W'(SEC_WIN_MAX) &&
                   request.window % SEC_WIN_COUNT_W'(SEC_WIN_UNIT) == '0);
  a_request_length :
  assert property (request_valid |-> request.len >= SEC_LEN_W'(2) &&
                   request.len <= SEC_LEN_W'(SEC_BITS) && SEC_LEN_W'(request.first) < request.len);
  a_channels_in_range :
  assert property ((drop_valid |-> 32'(drop_ch) < CHANNELS) and
                   (result_ch_valid |-> 32'(result_ch) < CHANNELS) and
                   (consume_valid |-> 32'(consume_ch) < CHANNELS) and
                   (win_en |-> 32'(win_ch) < CHANNELS));
  a_controls_known :
  assert property (!$isunknown(
      {request_valid, drop_valid, result_ch_valid, consume_valid, win_en, sec_valid, result_valid}
  ));

  // the pipeline's window port always wins
  a_window_port_free :
  assert property (window_read |-> !win_en);

  // dropped searches
  logic search_dropped_q;
  logic write_dropped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_dropped_q <= 1'b0;
      write_dropped_q  <= 1'b0;
    end else begin
      if (take) search_dropped_q <= 1'b0;
      else if (busy && drop_valid && drop_ch == search_ch) search_dropped_q <= 1'b1;
      if (score_done) begin
        write_dropped_q <= search_dropped_q || drop_valid && drop_ch == search_ch;
      end else if (write_pending && drop_valid && drop_ch == write_ch) begin
        write_dropped_q <= 1'b1;
      end
    end
  end

  // a complete window stays as it was until the engine has copied it
  logic [CHANNELS-1:0] queued_buffer_q;
  logic                queued_write;
  logic                queued_buffer;

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (request_valid && request.ch == CH_W'(ch)) queued_buffer_q[ch] <= request.buffer;
    end
  end

  assign queued_write  = channel_bit(queued, win_ch);
  assign queued_buffer = channel_bit(queued_buffer_q, win_ch);

  a_queued_window_kept :
  assert property (win_en && win_we && queued_write |-> win_buffer != queued_buffer);
  logic search_buffer_q;

  always_ff @(posedge clk) begin
    if (take) search_buffer_q <= channel_bit(queued_buffer_q, grant_ch);
  end

  a_searched_window_kept :
  assert property (win_en && win_we && busy && !window_done && !search_dropped_q &&
                   win_ch == search_ch |-> win_buffer != search_buffer_q);
  a_searched_buffer :
  assert property (score_start |-> search_buffer == search_buffer_q);

  // one search at a time, taken from a queued channel
  a_take_when_idle :
  assert property (take |-> !busy && !write_pending);
  a_take_queued :
  assert property (take |-> $onehot(
      grant
  ) && (queued & grant) == grant && channel_bit(
      grant, grant_ch
  ));
  a_take_clears_request :
  assert property (take |=> (queued & $past(grant)) == '0);
  a_start_when_busy :
  assert property (score_start |-> busy && !scoring);

  // one request and one result per channel; a drop clears both
  logic [CH_W-1:0] drop_ch_q;
  logic [CH_W-1:0] request_ch_q;
  logic [CH_W-1:0] consume_ch_q;
  logic [CH_W-1:0] write_ch_q;

  always_ff @(posedge clk) begin
    drop_ch_q <= drop_ch;
    request_ch_q <= request.ch;
    consume_ch_q <= consume_ch;
    write_ch_q <= write_ch;
  end

  a_drop_clears :
  assert property (drop_valid && !(request_valid && request.ch == drop_ch) |=> !channel_bit(
      queued, drop_ch_q
  ) && !channel_bit(
      held, drop_ch_q
  ));
  a_request_sets :
  assert property (request_valid |=> channel_bit(queued, request_ch_q));
  a_consume_clears :
  assert property (consume_valid && !(write_now && write_ch == consume_ch) |=> !channel_bit(
      held, consume_ch_q
  ));
  a_write_sets :
  assert property (write_now |=> channel_bit(held, write_ch_q));
  a_one_write_pending :
  assert property (score_done |-> !write_pending);

  // a dropped search leaves no result
  a_no_result_after_drop :
  assert property (score_done && score_lock && !(drop_valid && drop_ch == search_ch) |->
                   !search_dropped_q);
  a_no_write_after_drop :
  assert property (write_now |-> !write_dropped_q && !(drop_valid && drop_ch == write_ch));

  // results
  a_write_not_on_lookup :
  assert property (write_now |-> !result_ch_valid);
  a_result_after_lookup :
  assert property (result_valid |-> $past(result_ch_valid));
  a_score_in_window :
  assert property (score_done |-> score_best <= SEC_SCORE_W'(search_window) &&
                   score_second <= score_best && SEC_LEN_W'(score_hypothesis) < search_len);

  // secondary memory reads
  logic [3:0] outstanding_q;
  logic [3:0] reads_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      reads_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 4'(sec_valid && sec_ready) - 4'(sec_resp_valid);
      if (take) reads_q <= '0;
      else if (sec_valid && sec_ready) reads_q <= reads_q + 4'd1;
    end
  end

  a_sec_read_hold :
  assert property (sec_valid && !sec_ready |=> sec_valid && $stable(sec_ch) && $stable(sec_word));
  a_sec_read_channel :
  assert property (sec_valid |-> busy && sec_ch == search_ch && 4'(sec_word) == reads_q);
  a_sec_answer_expected :
  assert property (sec_resp_valid |-> outstanding_q != '0);
  a_sec_eight_reads :
  assert property (reads_q <= 4'(SEC_CODE_WORDS) && outstanding_q <= 4'(SEC_CODE_WORDS));
  a_sec_reads_before_score :
  assert property (score_start |-> reads_q == 4'(SEC_CODE_WORDS) && outstanding_q == '0);

  // every search ends within its bound
  logic [$clog2(MaxSearchCycles+1)-1:0] score_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !scoring) score_cycles_q <= '0;
    else if (32'(score_cycles_q) < MaxSearchCycles) score_cycles_q <= score_cycles_q + 1'b1;
  end

  a_search_ends :
  assert property (scoring |-> 32'(score_cycles_q) < MaxSearchCycles);

  // every request is taken within CHANNELS searches
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_fair
    logic [CH_W:0] passed_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !queued[ch]) passed_q <= '0;
      else if (take && !grant[ch]) passed_q <= passed_q + 1'b1;
    end

    a_taken_in_turn :
    assert property (32'(passed_q) < CHANNELS);
  end

  c_request_replaces :
  cover property (request_valid && |(queued & (CHANNELS'(1) << request.ch)));
  c_request_while_searched :
  cover property (request_valid && busy && request.ch == search_ch);
  c_drop_queued :
  cover property (drop_valid && |(queued & (CHANNELS'(1) << drop_ch)));
  c_drop_in_fetch :
  cover property (busy && !scoring && drop_valid && drop_ch == search_ch);
  c_drop_in_score :
  cover property (scoring && drop_valid && drop_ch == search_ch);
  c_drop_pending_write :
  cover property (write_pending && drop_valid && drop_ch == write_ch);
  c_write_waits :
  cover property (write_pending && result_ch_valid);
  c_write_meets_consume :
  cover property (write_now && consume_valid && consume_ch == write_ch);
  c_window_waits :
  cover property (busy && !window_done && win_en);
  c_sec_waits :
  cover property (sec_valid && !sec_ready);
  c_lock :
  cover property (score_done && score_lock);
  c_no_lock :
  cover property (score_done && !score_lock);

endmodule
