module tb_dec_gf;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_dec_pkg::*;

  localparam int MaxCodes = 64;
  localparam int MaxCases = 256;
  localparam int MaxSoft = MaxCases * GF_BITS * GF_COLS_MAX;
  localparam int MaxBits = MaxCases * GF_BITS * GF_INFO_MAX;
  localparam int MaxScratch = 256;
  localparam int EntryBits = 18;
  localparam int BufferWords = DEC_BUF_SYMBOLS / 8;
  localparam int Sizes = 3;
  localparam int FaultySizes = 2;
  // far above the slowest codeword the cases hold (200 columns, 512 entries, 31 iterations)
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
  logic                            code_want;
  logic                            code_read;
  logic      [DEC_CODE_ADDR_W-2:0] code_word;
  logic      [               35:0] code_data;
  logic                            code_stall;
  logic                            code_req_valid = 1'b0;
  logic                            code_req_ready;
  logic                            code_req_write = 1'b0;
  logic      [DEC_CODE_ADDR_W-1:0] code_req_addr = '0;
  logic      [      EntryBits-1:0] code_req_wdata = '0;
  logic                            code_resp_valid;
  logic      [      EntryBits-1:0] code_resp_rdata;

  rb_dec_gf u_gf (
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
  int scratch_count;
  int code_n[MaxCodes];
  int code_m[MaxCodes];
  int code_base[MaxCodes];
  int code_limit[MaxCodes];
  int code_entries[MaxCodes];
  int code_kind[MaxCodes];
  int case_code[MaxCases];
  int case_buffer_base[MaxCases];
  int case_zero[MaxCases];
  int case_iterations[MaxCases];
  int case_soft_offset[MaxCases];
  int case_bit_offset[MaxCases];
  int scratch_entry[MaxScratch];
  logic [EntryBits-1:0] memory_image[DEC_CODE_ENTRIES];
  logic [EntryBits-1:0] shadow[DEC_CODE_ENTRIES];
  logic [DEC_SOFT_W-1:0] soft_values[MaxSoft];
  logic expected_bits[MaxBits];

  int errors = 0;
  int host_percent = 20;
  int reset_case = -1;
  int reset_after = 0;
  int reset_bits = 0;
  longint cycle_limit = 0;
  int resets_done = 0;
  int early_percent = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  function automatic int info_bits(input int index);
    return GF_BITS * (code_n[case_code[index]] - code_m[case_code[index]]);
  endfunction

  // a faulty list or faulty sizes: the values are unspecified, and with faulty sizes the count
  function automatic bit checked(input int index);
    return case_zero[index] >= 0;
  endfunction

  function automatic bit sizes_valid(input int index);
    return code_kind[case_code[index]] != FaultySizes;
  endfunction

  function automatic int soft_count(input int index);
    return GF_BITS * code_n[case_code[index]];
  endfunction

  task automatic load_cases();
    int fd;
    int soft_total = 0;
    int bit_total = 0;
    string case_dir;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    void'($value$plusargs("HOST_RATE=%d", host_percent));
    void'($value$plusargs("RESET_CASE=%d", reset_case));
    void'($value$plusargs("RESET_AFTER=%d", reset_after));
    void'($value$plusargs("RESET_BITS=%d", reset_bits));
    void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));
    void'($value$plusargs("EARLY_START=%d", early_percent));
    fd = $fopen({case_dir, "/settings.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open settings");
    if ($fscanf(fd, "%d %d %d", code_count, case_count, scratch_count) != 3) begin
      $fatal(1, "bad settings");
    end
    $fclose(fd);
    if (code_count > MaxCodes || case_count > MaxCases || scratch_count > MaxScratch ||
        scratch_count == 0) begin
      $fatal(1, "too many codes, cases or scratch entries");
    end
    fd = $fopen({case_dir, "/codes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open codes");
    for (int index = 0; index < code_count; index++) begin
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d",
              code_n[index],
              code_m[index],
              code_base[index],
              code_limit[index],
              code_entries[index],
              code_kind[index]
          ) != 6) begin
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
      soft_total += soft_count(index);
      if (checked(index)) bit_total += info_bits(index);
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/scratch.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open scratch");
    for (int index = 0; index < scratch_count; index++) begin
      if ($fscanf(fd, "%d", scratch_entry[index]) != 1) $fatal(1, "bad scratch line %0d", index);
    end
    $fclose(fd);
    if (soft_total > MaxSoft || bit_total > MaxBits) $fatal(1, "cases too long");
    $readmemh({case_dir, "/memory.hex"}, memory_image);
    $readmemh({case_dir, "/soft.hex"}, soft_values, 0, soft_total - 1);
    $readmemh({case_dir, "/bits.hex"}, expected_bits, 0, bit_total - 1);
  endtask

  // host port, one access at a time
  semaphore host_lock = new(1);
  int host_reads = 0;
  int host_writes = 0;
  int host_waits = 0;
  int longest_wait = 0;

  // far beyond the longest pass that holds the code memory
  localparam int HostWaitMax = 100000;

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
      if (waited > HostWaitMax) begin
        $fatal(1, "TEST FAILED: a host access waited %0d cycles for the code memory", waited);
      end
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

  task automatic wait_idle_host();
    host_lock.get(1);
    host_lock.put(1);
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

  // code memory read rules
  int code_reads = 0;
  int code_stalls = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (code_read && !code_want) fail("code memory read without code_want");
      if (code_want && !code_read) fail("code_want held in a cycle without a read");
      if (code_read) code_reads++;
      if (code_read && code_stall) code_stalls++;
    end
  end

  // decoded bits, in two sets so that the next codeword can start before the last is checked
  int running_case = -1;
  int pending_case = -1;
  bit case_taken[MaxCases];
  longint taken_at[MaxCases];
  logic bit_seen[2][1 << DEC_PART_BITS_W];
  logic bit_got[2][1 << DEC_PART_BITS_W];
  int bits_seen[2];
  bit done_seen[2];
  logic done_zero[2];
  int done_count[2];
  int stray_reads = 0;

  always @(posedge clk) begin
    if (rst_n && bit_valid) begin
      if (running_case < 0) begin
        fail("bit with no codeword running");
      end else if (sizes_valid(running_case) && int'(bit_addr) >= info_bits(running_case)) begin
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
      if (bit_valid) fail("done in the cycle of a bit");
      if (running_case < 0 || done_seen[running_case%2]) begin
        fail("done with no codeword running");
      end else begin
        done_seen[running_case%2] = 1'b1;
        done_zero[running_case%2] = done_syndrome_zero;
        done_count[running_case%2] = int'(done_iterations);
        running_case = -1;
      end
    end
    if (!rst_n && start_ready) fail("start_ready in reset");
    if (rst_n && start_valid && start_ready) begin
      if (running_case >= 0) fail("start taken while a codeword runs");
      running_case = pending_case;
      pending_case = -1;
      case_taken[running_case] = 1'b1;
      taken_at[running_case] = cycle;
      for (int bit_index = 0; bit_index < (1 << DEC_PART_BITS_W); bit_index++) begin
        bit_seen[running_case%2][bit_index] = 1'b0;
      end
      bits_seen[running_case%2] = 0;
      done_seen[running_case%2] = 1'b0;
      start_valid <= 1'b0;
      start_code  <= dec_code_t'({$urandom, $urandom, $urandom});
      start_base  <= DEC_BUF_ADDR_W'($urandom);
    end
    if (rst_n && buf_rd_en) begin
      if (running_case < 0) begin
        fail("job buffer read with no codeword running");
      end else if (int'(buf_rd_addr) < case_buffer_base[running_case] / 8 ||
                   int'(buf_rd_addr) > (case_buffer_base[running_case] +
                                        soft_count(
              running_case
          ) - 1) / 8) begin
        stray_reads++;
        if (sizes_valid(running_case)) fail("job buffer read outside the codeword");
      end
    end
  end

  // a codeword that runs past the longest decode of the specification's limits hangs
  localparam longint CodewordCyclesMax = 4000000;

  always @(posedge clk) begin
    if (rst_n && running_case >= 0 && cycle - taken_at[running_case] > CodewordCyclesMax) begin
      $fatal(1, "TEST FAILED: codeword %0d still running after %0d cycles", running_case,
             CodewordCyclesMax);
    end
  end

  // host traffic during a decode: reads anywhere, writes to entries no code uses
  bit traffic_on = 1'b0;
  int traffic_generation = 0;

  task automatic traffic(input int generation);
    while (traffic_on && generation == traffic_generation) begin
      if ($urandom_range(99) < host_percent) begin
        if ($urandom_range(3) == 0) begin
          host_write(scratch_entry[$urandom_range(scratch_count-1)], EntryBits'($urandom));
        end else begin
          host_read($urandom_range(DEC_CODE_ENTRIES - 1));
        end
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // one codeword
  longint cycles_max[Sizes];
  longint cycles_sum[Sizes];
  int cycles_count[Sizes];
  int early_starts = 0;
  int faulty_done = 0;
  int late_starts = 0;
  int refused_cycles = 0;

  function automatic int standard_size(input int index);
    int n = code_n[case_code[index]];
    int m = code_m[case_code[index]];
    int entries = code_entries[case_code[index]];
    if (n == 200 && m == 100 && entries == 400) return 0;
    if (n == 88 && m == 44 && entries == 176) return 1;
    if (n == 96 && m == 48 && entries == 192) return 2;
    return -1;
  endfunction

  function automatic bit overlaps(input int first, input int second);
    int first_end = case_buffer_base[first] + soft_count(first);
    int second_end = case_buffer_base[second] + soft_count(second);
    return case_buffer_base[first] < second_end && case_buffer_base[second] < first_end;
  endfunction

  // the soft values of a codeword, and noise in every symbol that the running codeword leaves
  task automatic fill_buffer(input int index, input int keep);
    int base = case_buffer_base[index];
    for (int symbol = 0; symbol < DEC_BUF_SYMBOLS; symbol++) begin
      if (keep < 0 || symbol < case_buffer_base[keep] ||
          symbol >= case_buffer_base[keep] + soft_count(
              keep
          )) begin
        buffer_words[symbol/8][4*(symbol%8)+:4] = 4'($urandom);
      end
    end
    for (int value = 0; value < soft_count(index); value++) begin
      buffer_words[(base+value)/8][4*((base+value)%8)+:4] =
          soft_values[case_soft_offset[index]+value];
    end
  endtask

  task automatic present_start(input int index, input int keep);
    int code = case_code[index];
    fill_buffer(index, keep);
    case_taken[index] = 1'b0;
    pending_case = index;
    start_valid <= 1'b1;
    start_code <= '0;
    start_code.ctrl.code_type <= CODE_GF64;
    start_code.size.columns <= LDPC_COL_W'(code_n[code]);
    start_code.size.rows <= LDPC_ROW_W'(code_m[code]);
    start_code.list.base <= DEC_CODE_ADDR_W'(code_base[code]);
    start_code.list.iter_limit <= LDPC_ITER_W'(code_limit[code]);
    start_base <= DEC_BUF_ADDR_W'(case_buffer_base[index]);
  endtask

  // the next start waits on the busy engine, its soft values beside those of the running one
  task automatic start_early(input int index);
    repeat ($urandom_range(
        2000
    )) begin
      if (running_case != index) return;
      @(posedge clk);
    end
    if (running_case != index) return;
    present_start(index + 1, index);
    early_starts++;
    @(posedge clk);
    while (start_valid) begin
      if (!start_ready) refused_cycles++;
      @(posedge clk);
    end
  endtask

  task automatic run_case(input int index, output bit finished);
    int code = case_code[index];
    int bits = info_bits(index);
    int slot = index % 2;
    int size = standard_size(index);
    longint cycles;
    finished = 1'b0;
    if (pending_case != index && !case_taken[index]) begin
      if ($urandom_range(9) == 0) begin
        repeat ($urandom_range(200, 20)) @(posedge clk);
        late_starts++;
      end else begin
        repeat ($urandom_range(3)) @(posedge clk);
      end
      present_start(index, -1);
    end
    while (!case_taken[index]) @(posedge clk);
    traffic_on = 1'b1;
    traffic_generation++;
    fork
      traffic(traffic_generation);
    join_none
    if (early_percent > 0 && index + 1 < case_count && index != reset_case &&
        index + 1 != reset_case && !overlaps(
            index, index + 1
        ) && $urandom_range(
            99
        ) < early_percent) begin
      fork
        start_early(index);
      join_none
    end
    while (!(done_seen[slot] && running_case != index) && cycle - taken_at[index] < DecodeBound)
    begin
      if (index == reset_case && (reset_bits > 0 ? bits_seen[slot] >= reset_bits :
                                  cycle - taken_at[index] == longint'(reset_after))) begin
        traffic_on = 1'b0;
        return;
      end
      @(posedge clk);
    end
    traffic_on = 1'b0;
    cycles = cycle - taken_at[index];
    if (!done_seen[slot]) begin
      $fatal(1, "codeword %0d: no done in %0d cycles", index, DecodeBound);
    end
    finished = 1'b1;
    if (size >= 0) begin
      if (cycles > cycles_max[size]) cycles_max[size] = cycles;
      cycles_sum[size] += cycles;
      cycles_count[size]++;
    end
    if (sizes_valid(index) && bits_seen[slot] != bits) begin
      fail($sformatf("codeword %0d: %0d bits of %0d", index, bits_seen[slot], bits));
    end
    if (!checked(index)) begin
      faulty_done++;
      $display(
          "codeword %0d: faulty, n %0d, m %0d, limit %0d, %0d bits, %0d iterations, %0d cycles",
          index, code_n[code], code_m[code], code_limit[code], bits_seen[slot], done_count[slot],
          cycles);
      return;
    end
    for (int bit_index = 0; bit_index < bits; bit_index++) begin
      if (bit_seen[slot][bit_index] &&
          bit_got[slot][bit_index] !== expected_bits[case_bit_offset[index]+bit_index]) begin
        fail($sformatf(
             "codeword %0d: bit %0d is %0b, expected %0b",
             index,
             bit_index,
             bit_got[slot][bit_index],
             expected_bits[case_bit_offset[index]+bit_index]
             ));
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
    $display(
        "codeword %0d: n %0d, m %0d, %0d entries, %0d iterations, syndrome zero %0b, %0d cycles",
        index, code_n[code], code_m[code], code_entries[code], done_count[slot], done_zero[slot],
        cycles);
  endtask

  // reset in the middle of a decode, with the codeword presented again through the reset, and a
  // host access in the first cycle after it
  task automatic reset_in_decode(input int index);
    logic [EntryBits-1:0] rdata;
    int entry = $urandom_range(DEC_CODE_ENTRIES - 1);
    wait_idle_host();
    rst_n <= 1'b0;
    start_valid <= 1'b0;
    @(posedge clk);
    running_case = -1;
    present_start(index, -1);
    repeat (2) @(posedge clk);
    if (bit_valid || done_valid || code_resp_valid || buf_rd_en || code_read || code_want) begin
      fail("outputs active in reset");
    end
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
        reset_case = -1;
        reset_in_decode(index);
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
    $display("%0d code memory reads, %0d of them stalled by a host write", code_reads, code_stalls);
    $display("%0d starts presented to a busy engine, refused for %0d cycles, %0d late starts",
             early_starts, refused_cycles, late_starts);
    $display("%0d job buffer reads outside the codeword, %0d faulty codewords ended", stray_reads,
             faulty_done);
    for (int size = 0; size < Sizes; size++) begin
      if (cycles_count[size] > 0) begin
        $display("%s codewords: %0d, longest %0d cycles, mean %0d cycles",
                 size == 0 ? "(200, 100)" : size == 1 ? "(88, 44)" : "(96, 48)",
                 cycles_count[size], cycles_max[size], cycles_sum[size] / cycles_count[size]);
      end
    end
    if (cycle_limit > 0 && cycles_max[0] > cycle_limit) begin
      fail($sformatf("a (200, 100) codeword took %0d cycles, limit %0d", cycles_max[0], cycle_limit
           ));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
