module tb_sync_search #(
    parameter int CHANNELS = 80
);
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_sync_pkg::*;

  localparam int MaxCases = 1024;
  localparam int LatencyBound = 16;
  // cycles that the testbench's own lookups and window port accesses may add
  localparam int Slack = 8;
  localparam int ReopenCycles = 64;
  localparam int ReadCycles = 12;
  localparam int SecWords = SEC_BITS / CODE_WORD_W;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  logic                              win_en = 1'b0;
  logic                              win_we = 1'b0;
  logic            [       CH_W-1:0] win_ch = '0;
  logic                              win_buffer = 1'b0;
  logic            [SEC_WIN_MAX-1:0] win_wdata = '0;
  logic            [SEC_WIN_MAX-1:0] win_rdata;
  logic                              request_valid = 1'b0;
  search_request_t                   request = '0;
  logic                              drop_valid = 1'b0;
  logic            [       CH_W-1:0] drop_ch = '0;
  logic                              result_ch_valid = 1'b0;
  logic            [       CH_W-1:0] result_ch = '0;
  logic                              result_valid;
  search_result_t                    result;
  logic                              consume_valid = 1'b0;
  logic            [       CH_W-1:0] consume_ch = '0;
  logic            [ SYNC_TOL_W-1:0] tol_signed = '0;
  logic            [ SYNC_TOL_W-1:0] tol_magnitude = '0;

  rb_sec_rd_if sec_port ();

  rb_sync_search #(
      .CHANNELS(CHANNELS)
  ) u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .win_en         (win_en),
      .win_we         (win_we),
      .win_ch         (win_ch),
      .win_buffer     (win_buffer),
      .win_wdata      (win_wdata),
      .win_rdata      (win_rdata),
      .request_valid  (request_valid),
      .request        (request),
      .drop_valid     (drop_valid),
      .drop_ch        (drop_ch),
      .result_ch_valid(result_ch_valid),
      .result_ch      (result_ch),
      .result_valid   (result_valid),
      .result         (result),
      .consume_valid  (consume_valid),
      .consume_ch     (consume_ch),
      .tol_signed     (tol_signed),
      .tol_magnitude  (tol_magnitude),
      .sec_rd         (sec_port)
  );

  // cases
  string mode;
  int case_count;
  int setting_tol_signed;
  int setting_tol_magnitude;
  int case_ch[MaxCases];
  int case_gen[MaxCases];
  int case_first[MaxCases];
  int case_base[MaxCases];
  int case_len[MaxCases];
  int case_magnitude[MaxCases];
  int case_window[MaxCases];
  int case_lock[MaxCases];
  int case_hypothesis[MaxCases];
  int case_best[MaxCases];
  int case_second[MaxCases];
  logic [SEC_WIN_MAX-1:0] case_signs[MaxCases];
  logic [CODE_WORD_W-1:0] memory[CHANNELS*SecWords];

  int errors = 0;
  int sec_busy_percent = 2;
  int sec_busy_max = 20;
  int win_percent = 20;
  int lookup_percent = 12;
  int outstanding_limit = 6;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  task automatic load_cases();
    int fd;
    int channels;
    string case_dir;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    if (!$value$plusargs("MODE=%s", mode)) $fatal(1, "no +MODE");
    void'($value$plusargs("SEC_BUSY=%d", sec_busy_percent));
    void'($value$plusargs("SEC_BUSY_MAX=%d", sec_busy_max));
    void'($value$plusargs("WIN_RATE=%d", win_percent));
    void'($value$plusargs("LOOKUP_RATE=%d", lookup_percent));
    void'($value$plusargs("OUTSTANDING=%d", outstanding_limit));
    fd = $fopen({case_dir, "/settings.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open settings");
    if ($fscanf(
            fd, "%d %d %d %d", channels, setting_tol_signed, setting_tol_magnitude, case_count
        ) != 4) begin
      $fatal(1, "bad settings");
    end
    $fclose(fd);
    if (channels != CHANNELS) $fatal(1, "cases for %0d channels, build of %0d", channels, CHANNELS);
    if (case_count > MaxCases) $fatal(1, "%0d cases, at most %0d", case_count, MaxCases);
    fd = $fopen({case_dir, "/searches.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open searches");
    for (int index = 0; index < case_count; index++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d",
              case_ch[index],
              case_gen[index],
              case_first[index],
              case_base[index],
              case_len[index],
              case_magnitude[index],
              case_window[index],
              case_lock[index],
              case_hypothesis[index],
              case_best[index],
              case_second[index]
          ) != 11) begin
        $fatal(1, "bad search line %0d", index);
      end
    end
    $fclose(fd);
    $readmemh({case_dir, "/windows.hex"}, case_signs, 0, case_count - 1);
    $readmemh({case_dir, "/memory.hex"}, memory);
    tol_signed = SYNC_TOL_W'(setting_tol_signed);
    tol_magnitude = SYNC_TOL_W'(setting_tol_magnitude);
  endtask

  // scoreboard, one entry per channel
  int queued_case[CHANNELS];
  int queued_gen[CHANNELS];
  int queued_waits[CHANNELS];
  int search_case[CHANNELS];
  int search_gen[CHANNELS];
  bit search_dropped[CHANNELS];
  bit search_seen[CHANNELS];
  longint fetched_at[CHANNELS];
  int held_case[CHANNELS];
  int held_gen[CHANNELS];
  bit complete_buffer[CHANNELS];
  longint reopen_at[CHANNELS];
  bit keep_result[CHANNELS];
  bit request_pending[CHANNELS];
  bit consume_pending[CHANNELS];

  typedef struct {
    int ch;
    int case_index;
    int gen;
  } request_cmd_t;

  request_cmd_t request_queue[$];
  int drop_queue[$];
  int consume_queue[$];
  int lookup_queue[$];

  int searching_ch = -1;
  int responses = 0;
  int takes = 0;
  int results_seen = 0;
  int replaced = 0;
  int drops_in_search = 0;
  int max_latency = -1000;
  int max_waits = 0;
  longint last_result_at = 0;
  longint last_drop_at = -1;
  longint max_drop_gap = 0;
  int reset_cycles = 8;
  int drop_on_fetch = -1;

  function automatic bit channel_idle(int ch);
    return queued_case[ch] < 0 && search_case[ch] < 0 && held_case[ch] < 0 &&
        !request_pending[ch] && !consume_pending[ch];
  endfunction

  function automatic bit all_idle();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (!channel_idle(ch)) return 1'b0;
    end
    return request_queue.size() == 0 && drop_queue.size() == 0 && consume_queue.size() == 0;
  endfunction

  task automatic clear_scoreboard();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      queued_case[ch] = -1;
      queued_waits[ch] = 0;
      search_case[ch] = -1;
      search_dropped[ch] = 1'b0;
      search_seen[ch] = 1'b0;
      held_case[ch] = -1;
      consume_pending[ch] = 1'b0;
      keep_result[ch] = 1'b0;
    end
    consume_queue.delete();
    drop_queue.delete();
    searching_ch = -1;
    responses = 0;
  endtask

  initial begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      complete_buffer[ch] = 1'b0;
      reopen_at[ch] = 0;
      request_pending[ch] = 1'b0;
    end
    clear_scoreboard();
  end

  // expected payload of a case
  function automatic bit result_matches(int case_index, int gen);
    return case_lock[case_index] != 0 && int'(result.gen) == gen &&
        int'(result.hypothesis) == case_hypothesis[case_index] &&
        int'(result.best) == case_best[case_index] && int'(result.second) == case_second[case_index];
  endfunction

  // secondary memory model: answers two cycles after the take, with busy stretches
  logic [1:0] answer_valid = '0;
  int answer_address[2];
  int busy_left = 0;

  // lookups in flight, answered two edges after they are driven
  typedef struct {
    bit valid;
    int ch;
    int held;
    int held_gen;
    int searched;
    int searched_gen;
    bit dropped;
  } lookup_t;

  lookup_t lookup_history[2];

  initial begin
    lookup_history[0].valid = 1'b0;
    lookup_history[1].valid = 1'b0;
  end

  task automatic check_answer(input lookup_t lookup);
    int ch;
    bit known;
    bit fresh;
    ch = lookup.ch;
    if (result_valid) begin
      known = lookup.held >= 0 && result_matches(lookup.held, lookup.held_gen);
      fresh = lookup.searched >= 0 && !lookup.dropped &&
          result_matches(lookup.searched, lookup.searched_gen);
      if (!known && fresh && search_case[ch] == lookup.searched && !search_seen[ch]) begin
        int latency;
        latency = int'(cycle - 2 - fetched_at[ch]) - case_window[lookup.searched] -
            case_len[lookup.searched];
        if (latency > max_latency) max_latency = latency;
        if (latency > LatencyBound + Slack) fail($sformatf("result %0d cycles late", latency));
        search_seen[ch] = 1'b1;
        held_case[ch] = search_case[ch];
        held_gen[ch] = search_gen[ch];
        search_case[ch] = -1;
        results_seen++;
        last_result_at = cycle;
      end else if (!known && !fresh) begin
        fail($sformatf(
             "channel %0d: unexpected result gen %0d h %0d best %0d second %0d (held %0d, searched %0d%s)",
             ch,
             result.gen,
             result.hypothesis,
             result.best,
             result.second,
             lookup.held,
             lookup.searched,
             lookup.dropped ? ", dropped" : ""
             ));
      end
      if (held_case[ch] >= 0 && !keep_result[ch] && !consume_pending[ch]) begin
        consume_pending[ch] = 1'b1;
        consume_queue.push_back(ch);
      end
    end else if (lookup.held >= 0) begin
      fail($sformatf("channel %0d: result of case %0d lost", ch, lookup.held));
    end
  endtask

  // searches past their bound are over
  task automatic close_searches();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (search_case[ch] >= 0 && fetched_at[ch] >= 0 &&
          cycle > fetched_at[ch] + case_window[search_case[ch]] + case_len[search_case[ch]] +
          LatencyBound + Slack) begin
        if (case_lock[search_case[ch]] != 0 && !search_dropped[ch]) begin
          fail($sformatf("channel %0d: no result of case %0d", ch, search_case[ch]));
        end
        search_case[ch] = -1;
      end
    end
  endtask

  task automatic observe_take(int ch);
    takes++;
    if (queued_case[ch] < 0) begin
      fail($sformatf("channel %0d searched without a request", ch));
      return;
    end
    // the engine takes a request only once the previous search has left its result
    if (searching_ch >= 0 && search_case[searching_ch] >= 0) begin
      int previous;
      previous = searching_ch;
      if (fetched_at[previous] < 0) begin
        fail("a search started before the previous one read its code");
      end else if (case_lock[search_case[previous]] != 0 && !search_dropped[previous]) begin
        held_case[previous] = search_case[previous];
        held_gen[previous]  = search_gen[previous];
        results_seen++;
        last_result_at = cycle;
        lookup_queue.push_back(previous);
      end
      search_case[previous] = -1;
    end
    if (search_case[ch] >= 0) fail($sformatf("channel %0d searched twice at once", ch));
    if (last_drop_at >= 0 && cycle - last_drop_at > max_drop_gap)
      max_drop_gap = cycle - last_drop_at;
    last_drop_at = -1;
    search_case[ch] = queued_case[ch];
    search_gen[ch] = queued_gen[ch];
    search_dropped[ch] = 1'b0;
    search_seen[ch] = 1'b0;
    fetched_at[ch] = -1;
    queued_case[ch] = -1;
    searching_ch = ch;
    responses = 0;
    for (int other = 0; other < CHANNELS; other++) begin
      if (other != ch && queued_case[other] >= 0) begin
        queued_waits[other]++;
        if (queued_waits[other] > max_waits) max_waits = queued_waits[other];
        if (queued_waits[other] > CHANNELS - 1) begin
          fail($sformatf("channel %0d passed over %0d times", other, queued_waits[other]));
        end
      end
    end
  endtask

  always @(posedge clk) begin
    int touched;
    bit lookup_now;
    int lookup_target;
    lookup_t lookup;

    // answers and bounds
    if (lookup_history[1].valid && rst_n) check_answer(lookup_history[1]);
    lookup_history[1] = lookup_history[0];
    lookup_history[0].valid = 1'b0;
    close_searches();

    // secondary memory
    if (!rst_n) begin
      answer_valid = '0;
      busy_left = 0;
      sec_port.ready <= 1'b0;
      sec_port.resp_valid <= 1'b0;
    end else begin
      sec_port.resp_valid <= answer_valid[1];
      sec_port.resp_data  <= memory[answer_address[1]];
      if (sec_port.resp_valid && searching_ch >= 0) begin
        responses++;
        if (responses == SecWords) begin
          fetched_at[searching_ch] = cycle;
          // a drop in the cycle that starts the scoring
          if (searching_ch == drop_on_fetch) drop_queue.push_front(searching_ch);
        end
      end
      answer_valid[1]   = answer_valid[0];
      answer_address[1] = answer_address[0];
      answer_valid[0]   = sec_port.valid && sec_port.ready;
      answer_address[0] = int'(sec_port.ch) * SecWords + int'(sec_port.word);
      if (sec_port.valid && sec_port.ready) begin
        if (int'(sec_port.ch) >= CHANNELS) fail("secondary read of a channel out of range");
        else if (sec_port.word == '0) observe_take(int'(sec_port.ch));
      end
      if (busy_left > 0) busy_left--;
      else if ($urandom_range(99) < sec_busy_percent) busy_left = $urandom_range(sec_busy_max, 1);
      sec_port.ready <= busy_left == 0;
    end

    // pipeline side
    win_en <= 1'b0;
    win_we <= 1'b0;
    request_valid <= 1'b0;
    drop_valid <= 1'b0;
    result_ch_valid <= 1'b0;
    consume_valid <= 1'b0;
    touched = -1;

    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_n <= 1'b0;
      clear_scoreboard();
      lookup_history[1].valid = 1'b0;
    end else begin
      rst_n <= 1'b1;
      if (request_queue.size() != 0) begin
        request_cmd_t command;
        int ch;
        command = request_queue.pop_front();
        ch = command.ch;
        request_pending[ch] = 1'b0;
        win_en <= 1'b1;
        win_we <= 1'b1;
        win_ch <= CH_W'(ch);
        win_buffer <= !complete_buffer[ch];
        win_wdata <= case_signs[command.case_index];
        request_valid <= 1'b1;
        request.ch <= CH_W'(ch);
        request.gen <= GEN_W'(command.gen);
        request.buffer <= !complete_buffer[ch];
        request.first <= SEC_IDX_W'(case_first[command.case_index]);
        request.base <= SEC_IDX_W'(case_base[command.case_index]);
        request.len <= SEC_LEN_W'(case_len[command.case_index]);
        request.magnitude <= case_magnitude[command.case_index] != 0;
        request.window <= SEC_WIN_COUNT_W'(case_window[command.case_index]);
        complete_buffer[ch] = !complete_buffer[ch];
        reopen_at[ch] = cycle + ReopenCycles;
        if (queued_case[ch] >= 0) replaced++;
        else queued_waits[ch] = 0;
        queued_case[ch] = command.case_index;
        queued_gen[ch] = command.gen;
        touched = ch;
      end else if ($urandom_range(99) < win_percent) begin
        int ch;
        ch = $urandom_range(CHANNELS - 1);
        if (cycle >= reopen_at[ch]) begin
          win_en <= 1'b1;
          win_we <= $urandom_range(1);
          win_ch <= CH_W'(ch);
          win_buffer <= !complete_buffer[ch];
          win_wdata <= {
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          };
        end
      end

      if (drop_queue.size() != 0 && drop_queue[0] != touched) begin
        int ch;
        ch = drop_queue.pop_front();
        drop_valid <= 1'b1;
        drop_ch <= CH_W'(ch);
        queued_case[ch] = -1;
        if (search_case[ch] >= 0 && !search_dropped[ch]) begin
          search_dropped[ch] = 1'b1;
          drops_in_search++;
          last_drop_at = cycle;
        end
        held_case[ch] = -1;
        if (consume_pending[ch]) begin
          consume_pending[ch] = 1'b0;
          foreach (consume_queue[index]) begin
            if (consume_queue[index] == ch) begin
              consume_queue.delete(index);
              break;
            end
          end
        end
        touched = ch;
      end

      if (consume_queue.size() != 0 && consume_queue[0] != touched) begin
        int ch;
        ch = consume_queue.pop_front();
        consume_valid <= 1'b1;
        consume_ch <= CH_W'(ch);
        consume_pending[ch] = 1'b0;
        held_case[ch] = -1;
        touched = ch;
      end

      // lookups: the search under way every second cycle near its end, others at random
      lookup_now = 1'b0;
      lookup_target = -1;
      if (lookup_queue.size() != 0 && lookup_queue[0] != touched) begin
        lookup_target = lookup_queue.pop_front();
      end else if (searching_ch >= 0 && search_case[searching_ch] >= 0 &&
          fetched_at[searching_ch] >= 0 &&
          cycle % 2 == 0 && cycle >= fetched_at[searching_ch] + case_window[search_case[searching_ch]]
          + case_len[search_case[searching_ch]]) begin
        lookup_target = searching_ch;
      end else if ($urandom_range(99) < lookup_percent) begin
        lookup_target = $urandom_range(CHANNELS - 1);
      end
      if (lookup_target >= 0 && lookup_target != touched) begin
        lookup.valid = 1'b1;
        lookup.ch = lookup_target;
        lookup.held = held_case[lookup_target];
        lookup.held_gen = held_gen[lookup_target];
        lookup.searched = search_case[lookup_target];
        lookup.searched_gen = search_gen[lookup_target];
        lookup.dropped = search_dropped[lookup_target];
        lookup_history[0] = lookup;
        result_ch_valid <= 1'b1;
        result_ch <= CH_W'(lookup_target);
      end
    end
  end

  // every decision of the engine, locked or not, against its case
  int decisions = 0;

  always @(posedge clk) begin
    if (rst_n && u_search.score_done) begin
      int ch;
      int index;
      ch = int'(u_search.ch_q);
      index = ch < CHANNELS ? search_case[ch] : -1;
      decisions++;
      if (index < 0) begin
        fail($sformatf("channel %0d: a decision with no search", ch));
      end else if (!search_dropped[ch] && (int'(u_search.score_lock) != case_lock[index] ||
                                           int'(u_search.score_hypothesis) != case_hypothesis[index] ||
                                           int'(u_search.score_best) != case_best[index] ||
                                           int'(u_search.score_second) != case_second[index])) begin
        fail($sformatf(
             "case %0d: lock %0d h %0d best %0d second %0d, expected %0d %0d %0d %0d",
             index,
             u_search.score_lock,
             u_search.score_hypothesis,
             u_search.score_best,
             u_search.score_second,
             case_lock[index],
             case_hypothesis[index],
             case_best[index],
             case_second[index]
             ));
      end
    end
  end

  // scenario helpers
  task automatic issue(input int ch, input int case_index, input int gen);
    request_cmd_t command;
    command.ch = ch;
    command.case_index = case_index;
    command.gen = gen;
    request_pending[ch] = 1'b1;
    request_queue.push_back(command);
  endtask

  task automatic drop(input int ch);
    drop_queue.push_back(ch);
    while (drop_queue.size() != 0) @(posedge clk);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_taken(input int ch);
    while (request_pending[ch] || queued_case[ch] >= 0) @(posedge clk);
  endtask

  task automatic wait_fetched(input int ch);
    wait_taken(ch);
    while (search_case[ch] >= 0 && fetched_at[ch] < 0) @(posedge clk);
  endtask

  task automatic wait_idle(input int ch);
    while (!channel_idle(ch)) @(posedge clk);
  endtask

  task automatic wait_all_idle();
    while (!all_idle()) @(posedge clk);
  endtask

  function automatic int count_outstanding();
    int count;
    count = 0;
    for (int ch = 0; ch < CHANNELS; ch++) count += !channel_idle(ch);
    return count;
  endfunction

  // random windows, several channels waiting at once
  task automatic run_random();
    for (int index = 0; index < case_count; index++) begin
      while (!channel_idle(
          case_ch[index]
      ) || count_outstanding() >= outstanding_limit) begin
        @(posedge clk);
      end
      issue(case_ch[index], index, case_gen[index]);
      wait_cycles($urandom_range(30));
    end
    wait_all_idle();
  endtask

  // every channel at once
  task automatic run_drain();
    longint start;
    longint drained;
    start = cycle;
    for (int index = 0; index < case_count; index++) issue(case_ch[index], index, case_gen[index]);
    wait_all_idle();
    drained = last_result_at - start;
    $display("drain: %0d channels, W %0d, K %0d: %0d cycles, %0.1f us at 409.2 MHz, %0d a search",
             case_count, case_window[0], case_len[0], drained, real'(drained) / 409.2,
             drained / case_count);
    if (results_seen != case_count) fail($sformatf("%0d results of %0d", results_seen, case_count));
    if (drained > case_count * (case_window[0] + case_len[0] + LatencyBound + ReadCycles + Slack))
      fail("drain over its bound");
  endtask

  // directed steps; every channel holds the same code, so a case may go to any channel
  int next_case = 0;

  function automatic int take_case(input bit long_case);
    int index;
    index = next_case;
    if (index % 2 != (long_case ? 0 : 1)) index++;
    next_case = index + 1;
    if (index >= case_count) $fatal(1, "directed test ran out of cases");
    return index;
  endfunction

  task automatic run_directed();
    int a;
    int b;
    int c;
    int ch;
    int seen_before;

    // a queued request dropped
    a = take_case(1);
    issue(1, a, 1);
    wait_fetched(1);
    b = take_case(0);
    issue(2, b, 2);
    wait_cycles(5);
    drop(2);
    wait_all_idle();
    wait_cycles(200);

    // a queued request replaced by a newer window
    a = take_case(1);
    issue(3, a, 0);
    wait_fetched(3);
    b = take_case(0);
    c = take_case(0);
    issue(4, b, 1);
    wait_cycles(3);
    seen_before = results_seen;
    issue(4, c, 2);
    wait_all_idle();
    if (results_seen != seen_before + 2) fail("replaced request: results missing");

    // drops during the search, from the first read to just after the result
    for (int round = 0; round < 36; round++) begin
      int offset;
      ch = 5 + round % 4;
      a = take_case(round % 3 == 0);
      b = take_case(0);
      last_drop_at = -1;
      keep_result[ch] = round % 3 == 1;
      issue(ch, a, round % 4);
      issue(ch == 8 ? 5 : ch + 1, b, 3);
      if (round % 6 == 0) begin
        wait_taken(ch);
        drop(ch);
      end else if (round % 6 == 3) begin
        drop_on_fetch = ch;
        wait_fetched(ch);
        while (drop_queue.size() != 0) @(posedge clk);
        drop_on_fetch = -1;
      end else begin
        wait_fetched(ch);
        offset = $urandom_range(case_window[a] + case_len[a] + LatencyBound);
        // sweep the drop across the decision and the result write
        if (round % 3 == 1) offset = case_window[a] + case_len[a] + 4 + (round / 3) % 12;
        wait_cycles(offset);
        if (search_case[ch] >= 0 || held_case[ch] >= 0) drop(ch);
      end
      keep_result[ch] = 1'b0;
      if (round % 2 == 1) begin
        c = take_case(0);
        issue(ch, c, (round + 1) % 4);
      end
      wait_all_idle();
    end
    $display("drops during a search: %0d, longest wait from a drop to the next search: %0d cycles",
             drops_in_search, max_drop_gap);

    // a window completes while the channel's previous window is searched
    a = take_case(1);
    b = take_case(0);
    issue(9, a, 0);
    wait_fetched(9);
    seen_before = results_seen;
    issue(9, b, 1);
    wait_all_idle();
    if (results_seen != seen_before + 2) fail("request during a search: results missing");

    // a held result dropped
    a = take_case(0);
    keep_result[10] = 1'b1;
    issue(10, a, 2);
    while (held_case[10] < 0) @(posedge clk);
    wait_cycles(20);
    drop(10);
    keep_result[10] = 1'b0;
    wait_cycles(40);

    // the tolerances are taken with the request
    a = take_case(1);
    issue(11, a, 3);
    wait_taken(11);
    tol_signed = '1;
    tol_magnitude = '1;
    wait_all_idle();
    tol_signed = SYNC_TOL_W'(setting_tol_signed);
    tol_magnitude = SYNC_TOL_W'(setting_tol_magnitude);

    // a reset in mid-traffic, and a request in the first cycle after it
    for (int index = 0; index < 4; index++) issue(12 + index, take_case(1), index);
    wait_fetched(13);
    wait_cycles(100);
    reset_cycles = 3;
    a = take_case(0);
    issue(16, a, 1);
    wait_all_idle();
    wait_cycles(200);
    for (int index = 0; index < 4; index++) begin
      if (!channel_idle(12 + index)) fail("a channel kept its request over the reset");
    end
  endtask

  initial begin
    longint limit;
    if (!$value$plusargs("LIMIT=%d", limit)) limit = 2000000;
    wait (cycle > limit);
    $fatal(1, "watchdog after %0d cycles", limit);
  end

  initial begin
    sec_port.ready = 1'b0;
    sec_port.resp_valid = 1'b0;
    sec_port.resp_data = '0;
    load_cases();
    repeat (8) @(posedge clk);
    while (!rst_n) @(posedge clk);
    case (mode)
      "random": run_random();
      "drain": run_drain();
      "directed": run_directed();
      default: $fatal(1, "unknown mode %s", mode);
    endcase

    // nothing left behind
    wait_cycles(50);
    for (int ch = 0; ch < CHANNELS; ch++) lookup_queue.push_back(ch);
    while (lookup_queue.size() != 0) @(posedge clk);
    wait_cycles(4);
    $display(
        "%s: %0d cases, %0d searches, %0d decisions, %0d results, %0d replaced, latency after the reads W + K + %0d, longest wait %0d searches",
        mode, case_count, takes, decisions, results_seen, replaced, max_latency, max_waits);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
