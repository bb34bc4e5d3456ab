module tb_dec_ldpc;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_dec_pkg::*;

  localparam int MaxCodes = 64;
  localparam int MaxCases = 256;
  localparam int MaxSoft = MaxCases * LDPC_COLS_MAX;
  localparam int MaxBits = MaxCases * DEC_PART_BITS_MAX;
  localparam int EntryBits = 18;
  localparam int BufferWords = DEC_BUF_SYMBOLS / 8;
  // far above the slowest codeword the cases hold (1200 columns, 31 iterations)
  localparam longint DecodeBound = 2_000_000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  logic                            start_valid = 1'b0;
  logic                            start_ready;
  dec_code_t                       start_code = '0;
  logic      [ DEC_BUF_ADDR_W-1:0] start_base = '0;
  logic                            done_valid;
  logic                            done_syndrome_zero;
  logic      [    LDPC_ITER_W-1:0] done_iterations;
  logic                            buf_rd_en;
  logic      [ DEC_BUF_ADDR_W-4:0] buf_rd_addr;
  logic      [               31:0] buf_rd_data;
  logic                            bit_valid;
  logic      [DEC_PART_BITS_W-1:0] bit_addr;
  logic                            bit_value;
  logic                            code_req_valid = 1'b0;
  logic                            code_req_ready;
  logic                            code_req_write = 1'b0;
  logic      [DEC_CODE_ADDR_W-1:0] code_req_addr = '0;
  logic      [      EntryBits-1:0] code_req_wdata = '0;
  logic                            code_resp_valid;
  logic      [      EntryBits-1:0] code_resp_rdata;
  logic                            code_want;
  logic                            code_read;
  logic      [DEC_CODE_ADDR_W-2:0] code_word;
  logic      [    2*EntryBits-1:0] code_data;
  logic                            code_stall;

  rb_dec_ldpc u_ldpc (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (start_valid),
      .start_ready       (start_ready),
      .start_code        (start_code),
      .start_base        (start_base),
      .done_valid        (done_valid),
      .done_syndrome_zero(done_syndrome_zero),
      .done_iterations   (done_iterations),
      .buf_rd_en         (buf_rd_en),
      .buf_rd_addr       (buf_rd_addr),
      .buf_rd_data       (buf_rd_data),
      .bit_valid         (bit_valid),
      .bit_addr          (bit_addr),
      .bit_value         (bit_value),
      .code_want         (code_want),
      .code_read         (code_read),
      .code_word         (code_word),
      .code_data         (code_data),
      .code_stall        (code_stall)
  );

  rb_dec_ldpc_code u_code (
      .clk            (clk),
      .rst_n          (rst_n),
      .engine_want    (code_want),
      .engine_read    (code_read),
      .engine_word    (code_word),
      .engine_data    (code_data),
      .engine_stall   (code_stall),
      .code_req_valid (code_req_valid),
      .code_req_ready (code_req_ready),
      .code_req_write (code_req_write),
      .code_req_addr  (code_req_addr),
      .code_req_wdata (code_req_wdata),
      .code_resp_valid(code_resp_valid),
      .code_resp_rdata(code_resp_rdata)
  );

  // job buffer
  logic [31:0] buffer_words[BufferWords];

  always @(posedge clk) begin
    if (buf_rd_en) buf_rd_data <= buffer_words[buf_rd_addr];
  end

  // cases
  int code_count;
  int case_count;
  int scratch_base;
  int scratch_length;
  int code_n[MaxCodes];
  int code_m[MaxCodes];
  int code_base[MaxCodes];
  int code_limit[MaxCodes];
  int case_code[MaxCases];
  int case_buffer_base[MaxCases];
  int case_zero[MaxCases];
  int case_iterations[MaxCases];
  int case_soft_offset[MaxCases];
  int case_bit_offset[MaxCases];
  logic [EntryBits-1:0] memory_image[DEC_CODE_ENTRIES];
  logic [EntryBits-1:0] shadow[DEC_CODE_ENTRIES];
  logic [DEC_SOFT_W-1:0] soft_values[MaxSoft];
  logic expected_bits[MaxBits];
  logic expected_hard[MaxSoft];

  int errors = 0;
  int host_percent = 20;
  int reset_case = -1;
  int reset_after = 0;
  longint cycle_limit = 0;
  int resets_done = 0;
  int early_percent = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  task automatic load_cases();
    int fd;
    int soft_total = 0;
    int bit_total = 0;
    string case_dir;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    void'($value$plusargs("HOST_RATE=%d", host_percent));
    void'($value$plusargs("RESET_CASE=%d", reset_case));
    void'($value$plusargs("RESET_AFTER=%d", reset_after));
    void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));
    void'($value$plusargs("EARLY_START=%d", early_percent));
    fd = $fopen({case_dir, "/settings.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open settings");
    if ($fscanf(fd, "%d %d %d %d", code_count, case_count, scratch_base, scratch_length) != 4) begin
      $fatal(1, "bad settings");
    end
    $fclose(fd);
    if (code_count > MaxCodes || case_count > MaxCases) $fatal(1, "too many codes or cases");
    fd = $fopen({case_dir, "/codes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open codes");
    for (int index = 0; index < code_count; index++) begin
      if ($fscanf(
              fd, "%d %d %d %d", code_n[index], code_m[index], code_base[index], code_limit[index]
          ) != 4) begin
        $fatal(1, "bad code line %0d", index);
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open cases");
    for (int index = 0; index < case_count; index++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d",
              case_code[index],
              case_buffer_base[index],
              case_zero[index],
              case_iterations[index]
          ) != 4) begin
        $fatal(1, "bad case line %0d", index);
      end
      case_soft_offset[index] = soft_total;
      case_bit_offset[index]  = bit_total;
      soft_total += code_n[case_code[index]];
      bit_total += code_n[case_code[index]] - code_m[case_code[index]];
    end
    $fclose(fd);
    if (soft_total > MaxSoft || bit_total > MaxBits) $fatal(1, "cases too long");
    $readmemh({case_dir, "/memory.hex"}, memory_image);
    $readmemh({case_dir, "/soft.hex"}, soft_values, 0, soft_total - 1);
    $readmemh({case_dir, "/bits.hex"}, expected_bits, 0, bit_total - 1);
    $readmemh({case_dir, "/hard.hex"}, expected_hard, 0, soft_total - 1);
  endtask

  // host port, one access at a time
  semaphore host_lock = new(1);
  int host_reads = 0;
  int host_writes = 0;
  int host_waits = 0;
  int longest_wait = 0;

  task automatic host_access(input bit write, input int entry, input logic [EntryBits-1:0] wdata,
                             output logic [EntryBits-1:0] rdata);
    int waited = 0;
    host_lock.get(1);
    code_req_valid <= 1'b1;
    code_req_write <= write;
    code_req_addr  <= DEC_CODE_ADDR_W'(entry);
    code_req_wdata <= wdata;
    @(posedge clk);
    while (!code_req_ready) begin
      host_waits++;
      waited++;
      @(posedge clk);
    end
    if (waited > longest_wait) longest_wait = waited;
    code_req_valid <= 1'b0;
    @(posedge clk);
    while (!code_resp_valid) @(posedge clk);
    rdata = code_resp_rdata;
    if (write) begin
      shadow[entry] = wdata;
      host_writes++;
    end else begin
      host_reads++;
      if (rdata !== shadow[entry]) begin
        fail($sformatf("entry %0d reads %05h, wrote %05h", entry, rdata, shadow[entry]));
      end
    end
    host_lock.put(1);
  endtask

  task automatic host_write(input int entry, input logic [EntryBits-1:0] wdata);
    logic [EntryBits-1:0] unused;
    host_access(1'b1, entry, wdata, unused);
  endtask

  task automatic host_read(input int entry);
    logic [EntryBits-1:0] rdata;
    host_access(1'b0, entry, '0, rdata);
  endtask

  // responses, one per access
  int accesses_open = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      accesses_open <= accesses_open + int'(code_req_valid && code_req_ready) -
          int'(code_resp_valid);
      if (code_resp_valid && accesses_open == 0 && !(code_req_valid && code_req_ready)) begin
        fail("host response with no access open");
      end
    end else begin
      accesses_open <= 0;
    end
  end

  // decoded bits, in two sets so that the next codeword can start before the last is checked
  int running_case = -1;
  int pending_case = -1;
  bit case_taken[MaxCases];
  longint taken_at[MaxCases];
  logic bit_seen[2][DEC_PART_BITS_MAX];
  logic bit_got[2][DEC_PART_BITS_MAX];
  int bits_seen[2];
  bit done_seen[2];
  logic done_zero[2];
  int done_count[2];

  always @(posedge clk) begin
    if (rst_n && bit_valid) begin
      if (running_case < 0) begin
        fail("bit with no codeword running");
      end else if (int'(bit_addr) >= code_n[case_code[running_case]] -
                   code_m[case_code[running_case]]) begin
        fail($sformatf("bit %0d past the information bits", bit_addr));
      end else if (bit_seen[running_case%2][bit_addr]) begin
        fail($sformatf("bit %0d given twice", bit_addr));
      end else begin
        bit_seen[running_case%2][bit_addr] = 1'b1;
        bit_got[running_case%2][bit_addr]  = bit_value;
        bits_seen[running_case%2]++;
      end
    end
    if (rst_n && done_valid) begin
      if (running_case < 0 || done_seen[running_case%2]) begin
        fail("done with no codeword running");
      end else begin
        done_seen[running_case%2] = 1'b1;
        done_zero[running_case%2] = done_syndrome_zero;
        done_count[running_case%2] = int'(done_iterations);
        running_case = -1;
      end
    end
    if (rst_n && buf_rd_en && running_case < 0) fail("job buffer read with no codeword running");
    if (rst_n && start_valid && start_ready) begin
      if (running_case >= 0) fail("start taken while a codeword runs");
      running_case = pending_case;
      pending_case = -1;
      case_taken[running_case] = 1'b1;
      taken_at[running_case] = cycle;
      for (int bit_index = 0; bit_index < DEC_PART_BITS_MAX; bit_index++) begin
        bit_seen[running_case%2][bit_index] = 1'b0;
      end
      bits_seen[running_case%2] = 0;
      done_seen[running_case%2] = 1'b0;
      start_valid <= 1'b0;
      start_code  <= dec_code_t'($urandom);
    end
  end

  // host traffic during a decode: reads anywhere, writes in the scratch range
  bit traffic_on = 1'b0;
  int traffic_generation = 0;

  task automatic traffic(input int generation);
    while (traffic_on && generation == traffic_generation) begin
      if ($urandom_range(99) < host_percent) begin
        int entry;
        if ($urandom_range(3) == 0) begin
          entry = scratch_base + $urandom_range(scratch_length - 1);
          host_write(entry, EntryBits'($urandom));
        end else begin
          entry = $urandom_range(DEC_CODE_ENTRIES - 1);
          host_read(entry);
        end
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // one codeword
  longint longest_standard = 0;
  int early_starts = 0;
  int hard_checks = 0;
  int refused_cycles = 0;

  task automatic fill_buffer(input int index);
    int base = case_buffer_base[index];
    int n = code_n[case_code[index]];
    for (int word = 0; word < BufferWords; word++) buffer_words[word] = $urandom;
    for (int column = 0; column < n; column++) begin
      int symbol = base + column;
      buffer_words[symbol/8][4*(symbol%8)+:4] = soft_values[case_soft_offset[index]+column];
    end
  endtask

  task automatic present_start(input int index);
    int code = case_code[index];
    fill_buffer(index);
    case_taken[index] = 1'b0;
    pending_case = index;
    start_valid <= 1'b1;
    start_code <= '0;
    start_code.ctrl.code_type <= CODE_LDPC;
    start_code.size.columns <= LDPC_COL_W'(code_n[code]);
    start_code.size.rows <= LDPC_ROW_W'(code_m[code]);
    start_code.list.base <= DEC_CODE_ADDR_W'(code_base[code]);
    start_code.list.iter_limit <= LDPC_ITER_W'(code_limit[code]);
    start_base <= DEC_BUF_ADDR_W'(case_buffer_base[index]);
  endtask

  // the next start waits on a busy engine from the first bit of this codeword, once the engine
  // no longer reads the job buffer
  task automatic start_early(input int index);
    int slot = index % 2;
    while (running_case == index && bits_seen[slot] == 0) @(posedge clk);
    if (running_case != index) return;
    present_start(index + 1);
    early_starts++;
    @(posedge clk);
    while (start_valid) begin
      if (!start_ready) refused_cycles++;
      @(posedge clk);
    end
  endtask

  task automatic run_case(input int index, output bit finished);
    int code = case_code[index];
    int k = code_n[code] - code_m[code];
    int slot = index % 2;
    longint cycles;
    finished = 1'b0;
    if (pending_case != index && !case_taken[index]) begin
      repeat ($urandom_range(3)) @(posedge clk);
      present_start(index);
    end
    while (!case_taken[index]) @(posedge clk);
    traffic_on = 1'b1;
    traffic_generation++;
    fork
      traffic(traffic_generation);
    join_none
    if (early_percent > 0 && index + 1 < case_count && index != reset_case &&
        index + 1 != reset_case && $urandom_range(
            99
        ) < early_percent) begin
      fork
        start_early(index);
      join_none
    end
    while (!(done_seen[slot] && running_case != index) && cycle - taken_at[index] < DecodeBound)
    begin
      if (index == reset_case && cycle - taken_at[index] == longint'(reset_after)) begin
        traffic_on = 1'b0;
        return;
      end
      @(posedge clk);
    end
    traffic_on = 1'b0;
    cycles = cycle - taken_at[index];
    if (!done_seen[slot]) begin
      fail($sformatf("codeword %0d: no done in %0d cycles", index, DecodeBound));
      return;
    end
    if (code_n[code] == LDPC_COLS_MAX && cycles > longest_standard) longest_standard = cycles;
    finished = 1'b1;
    if (bits_seen[slot] != k) begin
      fail($sformatf("codeword %0d: %0d bits of %0d", index, bits_seen[slot], k));
    end
    for (int bit_index = 0; bit_index < k; bit_index++) begin
      if (bit_seen[slot][bit_index] &&
          bit_got[slot][bit_index] !== expected_bits[case_bit_offset[index]+bit_index]) begin
        fail($sformatf("codeword %0d: bit %0d is %0b", index, bit_index, bit_got[slot][bit_index]));
      end
    end
    // the parity columns never leave the engine, so their hard decisions are checked inside it,
    // before the next codeword's load overwrites them
    if (index + 1 < case_count && case_taken[index+1] && cycle - taken_at[index+1] > 1) begin
      fail($sformatf("codeword %0d: hard decisions overwritten before their check", index));
    end else begin
      hard_checks++;
      for (int column = 0; column < code_n[code]; column++) begin
        if (u_ldpc.hard_q[column] !== expected_hard[case_soft_offset[index]+column]) begin
          fail($sformatf(
               "codeword %0d: hard decision of column %0d is %0b",
               index,
               column,
               u_ldpc.hard_q[column]
               ));
        end
      end
    end
    if (done_zero[slot] !== case_zero[index][0] || done_count[slot] != case_iterations[index]) begin
      fail($sformatf(
           "codeword %0d: syndrome zero %0b after %0d iterations, expected %0d after %0d",
           index,
           done_zero[slot],
           done_count[slot],
           case_zero[index],
           case_iterations[index]
           ));
    end
    $display("codeword %0d: n %0d, k %0d, %0d iterations, syndrome zero %0b, %0d cycles", index,
             code_n[code], k, done_count[slot], done_zero[slot], cycles);
  endtask

  // reset in the middle of a decode, and a host access in the first cycle after it
  task automatic reset_in_decode();
    logic [EntryBits-1:0] rdata;
    int entry = $urandom_range(DEC_CODE_ENTRIES - 1);
    wait_idle_host();
    rst_n <= 1'b0;
    start_valid <= 1'b0;
    @(posedge clk);
    running_case = -1;
    pending_case = -1;
    repeat (2) @(posedge clk);
    if (bit_valid || done_valid || code_resp_valid || buf_rd_en) fail("outputs active in reset");
    if (start_ready || code_req_ready) fail("a port takes a transfer in reset");
    rst_n <= 1'b1;
    code_req_valid <= 1'b1;
    code_req_write <= 1'b0;
    code_req_addr <= DEC_CODE_ADDR_W'(entry);
    @(posedge clk);
    if (!start_ready || !code_req_ready) fail("engine not idle in the first cycle after reset");
    while (!code_req_ready) @(posedge clk);
    code_req_valid <= 1'b0;
    @(posedge clk);
    while (!code_resp_valid) @(posedge clk);
    rdata = code_resp_rdata;
    if (rdata !== shadow[entry]) fail($sformatf("entry %0d reads %05h after reset", entry, rdata));
    $display("reset in a decode: engine idle and code memory kept");
  endtask

  task automatic wait_idle_host();
    host_lock.get(1);
    host_lock.put(1);
  endtask

  initial begin
    bit finished;
    int order[DEC_CODE_ENTRIES];
    load_cases();
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // code memory through the host port, in random order
    for (int entry = 0; entry < DEC_CODE_ENTRIES; entry++) order[entry] = entry;
    order.shuffle();
    for (int index = 0; index < DEC_CODE_ENTRIES; index++) begin
      host_write(order[index], memory_image[order[index]]);
    end
    for (int index = 0; index < 512; index++) host_read($urandom_range(DEC_CODE_ENTRIES - 1));

    // codewords
    for (int index = 0; index < case_count; index++) begin
      run_case(index, finished);
      if (!finished && index == reset_case) begin
        reset_in_decode();
        case_taken[index] = 1'b0;
        reset_case = -1;
        resets_done++;
        run_case(index, finished);
      end
    end
    if (reset_case >= 0) fail($sformatf("codeword %0d ended before its reset", reset_case));

    // whole memory back
    wait_idle_host();
    for (int entry = 0; entry < DEC_CODE_ENTRIES; entry++) host_read(entry);
    repeat (4) @(posedge clk);

    $display(
        "%0d codewords, %0d resets, %0d host reads, %0d host writes, %0d cycles waited for the engine, longest wait %0d",
        case_count, resets_done, host_reads, host_writes, host_waits, longest_wait);
    $display("%0d starts presented to a busy engine, refused for %0d cycles", early_starts,
             refused_cycles);
    $display("hard decisions of every column checked for %0d codewords", hard_checks);
    if (longest_standard > 0) begin
      $display("longest (1200, 600) codeword: %0d cycles", longest_standard);
    end
    if (cycle_limit > 0 && longest_standard > cycle_limit) begin
      fail($sformatf(
           "a (1200, 600) codeword took %0d cycles, limit %0d", longest_standard, cycle_limit));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
