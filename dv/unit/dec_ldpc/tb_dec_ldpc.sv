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
      .code_req_valid    (code_req_valid),
      .code_req_ready    (code_req_ready),
      .code_req_write    (code_req_write),
      .code_req_addr     (code_req_addr),
      .code_req_wdata    (code_req_wdata),
      .code_resp_valid   (code_resp_valid),
      .code_resp_rdata   (code_resp_rdata)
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

  // decoded bits
  int running_case = -1;
  logic bit_seen[DEC_PART_BITS_MAX];
  logic bit_got[DEC_PART_BITS_MAX];
  int bits_seen = 0;
  bit done_seen = 1'b0;
  logic done_zero;
  int done_count;

  always @(posedge clk) begin
    if (rst_n && bit_valid) begin
      if (running_case < 0) begin
        fail("bit with no codeword running");
      end else if (int'(bit_addr) >= code_n[case_code[running_case]] -
                   code_m[case_code[running_case]]) begin
        fail($sformatf("bit %0d past the information bits", bit_addr));
      end else if (bit_seen[bit_addr]) begin
        fail($sformatf("bit %0d given twice", bit_addr));
      end else begin
        bit_seen[bit_addr] = 1'b1;
        bit_got[bit_addr]  = bit_value;
        bits_seen++;
      end
    end
    if (rst_n && done_valid) begin
      if (running_case < 0 || done_seen) fail("done with no codeword running");
      done_seen  = 1'b1;
      done_zero  = done_syndrome_zero;
      done_count = int'(done_iterations);
    end
    if (rst_n && buf_rd_en && running_case < 0) fail("job buffer read with no codeword running");
  end

  // host traffic during a decode: reads anywhere, writes in the scratch range
  bit traffic_on = 1'b0;

  task automatic traffic();
    while (traffic_on) begin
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

  task automatic fill_buffer(input int index);
    int base = case_buffer_base[index];
    int n = code_n[case_code[index]];
    for (int word = 0; word < BufferWords; word++) buffer_words[word] = $urandom;
    for (int column = 0; column < n; column++) begin
      int symbol = base + column;
      buffer_words[symbol/8][4*(symbol%8)+:4] = soft_values[case_soft_offset[index]+column];
    end
  endtask

  task automatic run_case(input int index, output bit finished);
    int code = case_code[index];
    int k = code_n[code] - code_m[code];
    longint started;
    longint cycles;
    fill_buffer(index);
    for (int bit_index = 0; bit_index < DEC_PART_BITS_MAX; bit_index++) bit_seen[bit_index] = 1'b0;
    bits_seen = 0;
    done_seen = 1'b0;
    finished  = 1'b0;
    repeat ($urandom_range(3)) @(posedge clk);
    start_valid <= 1'b1;
    start_code <= '0;
    start_code.ctrl.code_type <= CODE_LDPC;
    start_code.size.columns <= LDPC_COL_W'(code_n[code]);
    start_code.size.rows <= LDPC_ROW_W'(code_m[code]);
    start_code.list.base <= DEC_CODE_ADDR_W'(code_base[code]);
    start_code.list.iter_limit <= LDPC_ITER_W'(code_limit[code]);
    start_base <= DEC_BUF_ADDR_W'(case_buffer_base[index]);
    @(posedge clk);
    while (!start_ready) @(posedge clk);
    start_valid <= 1'b0;
    start_code  <= dec_code_t'($urandom);
    running_case = index;
    started = cycle;
    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    while (!done_seen && cycle - started < DecodeBound) begin
      if (index == reset_case && cycle - started == longint'(reset_after)) begin
        traffic_on = 1'b0;
        return;
      end
      @(posedge clk);
    end
    traffic_on = 1'b0;
    cycles = cycle - started;
    if (!done_seen) begin
      fail($sformatf("codeword %0d: no done in %0d cycles", index, DecodeBound));
      return;
    end
    if (code_n[code] == LDPC_COLS_MAX && cycles > longest_standard) longest_standard = cycles;
    finished = 1'b1;
    if (bits_seen != k) fail($sformatf("codeword %0d: %0d bits of %0d", index, bits_seen, k));
    for (int bit_index = 0; bit_index < k; bit_index++) begin
      if (bit_seen[bit_index] && bit_got[bit_index] !== expected_bits[case_bit_offset[index]+bit_index]) begin
        fail($sformatf("codeword %0d: bit %0d is %0b", index, bit_index, bit_got[bit_index]));
      end
    end
    // the parity columns never leave the engine, so their hard decisions are checked inside it
    for (int column = 0; column < code_n[code]; column++) begin
      if (u_ldpc.hard_q[column] !== expected_hard[case_soft_offset[index]+column]) begin
        fail(
            $sformatf(
            "codeword %0d: hard decision of column %0d is %0b", index, column, u_ldpc.hard_q[column]
            ));
      end
    end
    if (done_zero !== case_zero[index][0] || done_count != case_iterations[index]) begin
      fail($sformatf(
           "codeword %0d: syndrome zero %0b after %0d iterations, expected %0d after %0d",
           index,
           done_zero,
           done_count,
           case_zero[index],
           case_iterations[index]
           ));
    end
    $display("codeword %0d: n %0d, k %0d, %0d iterations, syndrome zero %0b, %0d cycles", index,
             code_n[code], k, done_count, done_zero, cycles);
    running_case = -1;
  endtask

  // reset in the middle of a decode, and a host access in the first cycle after it
  task automatic reset_in_decode();
    logic [EntryBits-1:0] rdata;
    int entry = $urandom_range(DEC_CODE_ENTRIES - 1);
    wait_idle_host();
    rst_n <= 1'b0;
    @(posedge clk);
    running_case = -1;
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
