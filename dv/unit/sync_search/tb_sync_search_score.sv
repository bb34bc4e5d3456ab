module tb_sync_search_score;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_sync_pkg::*;

  localparam int MaxCases = 256;
  localparam int MaxChannels = 8;
  localparam int SecWords = SEC_BITS / CODE_WORD_W;
  // decision after W + K + 9 cycles, with margin
  localparam int DoneSlack = 16;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  logic                       code_we = 1'b0;
  logic [     SEC_WORD_W-1:0] code_word = '0;
  logic [    CODE_WORD_W-1:0] code_data = '0;
  logic                       window_we = 1'b0;
  logic [    SEC_WIN_MAX-1:0] window_data = '0;
  logic                       start = 1'b0;
  logic [      SEC_IDX_W-1:0] first = '0;
  logic [      SEC_IDX_W-1:0] base = '0;
  logic [      SEC_LEN_W-1:0] len = '0;
  logic [SEC_WIN_COUNT_W-1:0] window = '0;
  logic                       magnitude = 1'b0;
  logic [     SYNC_TOL_W-1:0] tolerance = '0;
  logic                       done;
  logic                       lock;
  logic [      SEC_IDX_W-1:0] hypothesis;
  logic [    SEC_SCORE_W-1:0] best;
  logic [    SEC_SCORE_W-1:0] second;

  rb_sync_search_score u_score (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_we    (code_we),
      .code_word  (code_word),
      .code_data  (code_data),
      .window_we  (window_we),
      .window_data(window_data),
      .start      (start),
      .abort      (1'b0),
      .first      (first),
      .base       (base),
      .len        (len),
      .window     (window),
      .magnitude  (magnitude),
      .tolerance  (tolerance),
      .done       (done),
      .lock       (lock),
      .hypothesis (hypothesis),
      .best       (best),
      .second     (second)
  );

  // cases
  int case_count;
  int channels;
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
  logic [CODE_WORD_W-1:0] memory[MaxChannels*SecWords];

  bit vary_window = 1'b0;
  int errors = 0;
  int locks = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  task automatic load_cases();
    int fd;
    string case_dir;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    vary_window = $test$plusargs("VARY_WINDOW");
    fd = $fopen({case_dir, "/settings.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open settings");
    if ($fscanf(
            fd, "%d %d %d %d", channels, setting_tol_signed, setting_tol_magnitude, case_count
        ) != 4) begin
      $fatal(1, "bad settings");
    end
    $fclose(fd);
    if (channels > MaxChannels)
      $fatal(1, "cases for %0d channels, at most %0d", channels, MaxChannels);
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
    $readmemh({case_dir, "/memory.hex"}, memory, 0, channels * SecWords - 1);
  endtask

  // code words and window, then the start with the case's settings
  task automatic start_search(input int index);
    for (int word = 0; word < SecWords; word++) begin
      code_we   <= 1'b1;
      code_word <= SEC_WORD_W'(word);
      code_data <= memory[case_ch[index]*SecWords+word];
      @(posedge clk);
    end
    code_we <= 1'b0;
    window_we <= 1'b1;
    window_data <= case_signs[index];
    @(posedge clk);
    window_we <= 1'b0;
    start <= 1'b1;
    first <= SEC_IDX_W'(case_first[index]);
    base <= SEC_IDX_W'(case_base[index]);
    len <= SEC_LEN_W'(case_len[index]);
    window <= SEC_WIN_COUNT_W'(case_window[index]);
    magnitude <= case_magnitude[index] != 0;
    tolerance <= SYNC_TOL_W'(case_magnitude[index] != 0 ? setting_tol_magnitude : setting_tol_signed);
    @(posedge clk);
    start <= 1'b0;
  endtask

  // other settings in every cycle after the start, the window only with +VARY_WINDOW
  task automatic vary_settings(input int index);
    int limit;
    limit = case_window[index] + case_len[index] + DoneSlack;
    for (int wait_cycles = 0; wait_cycles <= limit; wait_cycles++) begin
      first <= SEC_IDX_W'($urandom_range(SEC_BITS - 1));
      len <= SEC_LEN_W'($urandom_range(SEC_BITS, 2));
      tolerance <= SYNC_TOL_W'($urandom_range(255));
      if (vary_window) window <= SEC_WIN_COUNT_W'(SEC_WIN_UNIT * $urandom_range(16, 1));
      @(posedge clk);
      #0.1;
      if (done) return;
    end
    $fatal(1, "case %0d: no result %0d cycles after the start", index, limit);
  endtask

  task automatic check_result(input int index);
    if (lock !== (case_lock[index] != 0)) begin
      fail($sformatf("case %0d: lock %b, expected %0d", index, lock, case_lock[index]));
    end
    if (hypothesis !== SEC_IDX_W'(case_hypothesis[index])) begin
      fail($sformatf(
           "case %0d: hypothesis %0d, expected %0d", index, hypothesis, case_hypothesis[index]));
    end
    if (best !== SEC_SCORE_W'(case_best[index])) begin
      fail($sformatf("case %0d: best %0d, expected %0d", index, best, case_best[index]));
    end
    if (second !== SEC_SCORE_W'(case_second[index])) begin
      fail($sformatf("case %0d: second %0d, expected %0d", index, second, case_second[index]));
    end
  endtask

  initial begin
    load_cases();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int index = 0; index < case_count; index++) begin
      start_search(index);
      vary_settings(index);
      check_result(index);
      locks += case_lock[index];
    end

    $display("%0d searches, %0d locking, settings changed after every start", case_count, locks);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
