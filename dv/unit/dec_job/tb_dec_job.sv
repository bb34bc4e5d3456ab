module tb_dec_job;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_dec_pkg::*;

  localparam int L1Channels = 4;
  localparam int E5Channels = 4;
  localparam int Channels = L1Channels + E5Channels;
  localparam int MemWords = 256;
  localparam int MaxJobs = 2048;
  localparam int MaxRecords = 8192;
  localparam int MaxLatency = 8;
  localparam int MetricsW = VIT_STATES * VIT_SAVE_W;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  logic                                 job_valid = 1'b0;
  logic                                 job_ready;
  dec_job_t                             job = '0;
  logic                                 job_abort = 1'b0;
  logic                                 job_copied;
  logic                                 mem_rd_valid;
  logic                                 mem_rd_ready = 1'b0;
  logic           [DEC_WORD_ADDR_W-1:0] mem_rd_addr;
  logic                                 mem_rd_data_valid = 1'b0;
  logic           [     DEC_WORD_W-1:0] mem_rd_data = '0;
  dec_format_t                          formats                        [DEC_FORMATS];
  dec_code_t                            codes                          [  DEC_CODES];
  logic                                 vit_buf_rd_en = 1'b0;
  logic           [ DEC_BUF_ADDR_W-4:0] vit_buf_rd_addr = '0;
  logic                                 vit_bit_valid = 1'b0;
  logic           [DEC_PART_BITS_W-1:0] vit_bit_addr = '0;
  logic                                 vit_bit_value = 1'b0;
  logic                                 ldpc_buf_rd_en = 1'b0;
  logic           [ DEC_BUF_ADDR_W-4:0] ldpc_buf_rd_addr = '0;
  logic                                 ldpc_bit_valid = 1'b0;
  logic           [DEC_PART_BITS_W-1:0] ldpc_bit_addr = '0;
  logic                                 ldpc_bit_value = 1'b0;
  logic                                 gf_buf_rd_en = 1'b0;
  logic           [ DEC_BUF_ADDR_W-4:0] gf_buf_rd_addr = '0;
  logic                                 gf_bit_valid = 1'b0;
  logic           [DEC_PART_BITS_W-1:0] gf_bit_addr = '0;
  logic                                 gf_bit_value = 1'b0;
  logic           [               31:0] buf_rd_data;
  logic                                 vit_start_valid;
  logic                                 vit_start_ready = 1'b0;
  logic                                 vit_start_continuous;
  logic                                 vit_start_zero;
  dec_code_ctrl_t                       vit_start_code;
  logic           [     VIT_STEP_W-1:0] vit_start_steps;
  logic           [     VIT_STEP_W-1:0] vit_start_bits;
  logic           [ DEC_BUF_ADDR_W-1:0] vit_start_base;
  logic           [       MetricsW-1:0] vit_start_metrics;
  logic                                 vit_done_valid = 1'b0;
  logic           [     VIT_COST_W-1:0] vit_done_cost = '0;
  logic           [       MetricsW-1:0] vit_done_metrics = '0;
  logic                                 ldpc_start_valid;
  logic                                 ldpc_start_ready = 1'b0;
  dec_code_t                            ldpc_start_code;
  logic           [ DEC_BUF_ADDR_W-1:0] ldpc_start_base;
  logic                                 ldpc_done_valid = 1'b0;
  logic                                 ldpc_done_syndrome_zero = 1'b0;
  logic           [    LDPC_ITER_W-1:0] ldpc_done_iterations = '0;
  logic                                 gf_start_valid;
  logic                                 gf_start_ready = 1'b0;
  dec_code_t                            gf_start_code;
  logic           [ DEC_BUF_ADDR_W-1:0] gf_start_base;
  logic                                 gf_done_valid = 1'b0;
  logic                                 gf_done_syndrome_zero = 1'b0;
  logic           [    LDPC_ITER_W-1:0] gf_done_iterations = '0;
  logic                                 ev_frame;
  logic                                 ev_fail;
  logic                                 ev_slip;

  rb_record_if record ();

  rb_dec_job #(
      .L1_CHANNELS(L1Channels),
      .E5_CHANNELS(E5Channels)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .job_valid              (job_valid),
      .job_ready              (job_ready),
      .job                    (job),
      .job_abort              (job_abort),
      .job_copied             (job_copied),
      .mem_rd_valid           (mem_rd_valid),
      .mem_rd_ready           (mem_rd_ready),
      .mem_rd_addr            (mem_rd_addr),
      .mem_rd_data_valid      (mem_rd_data_valid),
      .mem_rd_data            (mem_rd_data),
      .formats                (formats),
      .codes                  (codes),
      .vit_buf_rd_en          (vit_buf_rd_en),
      .vit_buf_rd_addr        (vit_buf_rd_addr),
      .vit_bit_valid          (vit_bit_valid),
      .vit_bit_addr           (vit_bit_addr),
      .vit_bit_value          (vit_bit_value),
      .ldpc_buf_rd_en         (ldpc_buf_rd_en),
      .ldpc_buf_rd_addr       (ldpc_buf_rd_addr),
      .ldpc_bit_valid         (ldpc_bit_valid),
      .ldpc_bit_addr          (ldpc_bit_addr),
      .ldpc_bit_value         (ldpc_bit_value),
      .gf_buf_rd_en           (gf_buf_rd_en),
      .gf_buf_rd_addr         (gf_buf_rd_addr),
      .gf_bit_valid           (gf_bit_valid),
      .gf_bit_addr            (gf_bit_addr),
      .gf_bit_value           (gf_bit_value),
      .buf_rd_data            (buf_rd_data),
      .vit_start_valid        (vit_start_valid),
      .vit_start_ready        (vit_start_ready),
      .vit_start_continuous   (vit_start_continuous),
      .vit_start_zero         (vit_start_zero),
      .vit_start_code         (vit_start_code),
      .vit_start_steps        (vit_start_steps),
      .vit_start_bits         (vit_start_bits),
      .vit_start_base         (vit_start_base),
      .vit_start_metrics      (vit_start_metrics),
      .vit_done_valid         (vit_done_valid),
      .vit_done_cost          (vit_done_cost),
      .vit_done_metrics       (vit_done_metrics),
      .ldpc_start_valid       (ldpc_start_valid),
      .ldpc_start_ready       (ldpc_start_ready),
      .ldpc_start_code        (ldpc_start_code),
      .ldpc_start_base        (ldpc_start_base),
      .ldpc_done_valid        (ldpc_done_valid),
      .ldpc_done_syndrome_zero(ldpc_done_syndrome_zero),
      .ldpc_done_iterations   (ldpc_done_iterations),
      .gf_start_valid         (gf_start_valid),
      .gf_start_ready         (gf_start_ready),
      .gf_start_code          (gf_start_code),
      .gf_start_base          (gf_start_base),
      .gf_done_valid          (gf_done_valid),
      .gf_done_syndrome_zero  (gf_done_syndrome_zero),
      .gf_done_iterations     (gf_done_iterations),
      .record                 (record),
      .ev_frame               (ev_frame),
      .ev_fail                (ev_fail),
      .ev_slip                (ev_slip)
  );

  // cases
  string mode;
  int job_count;
  int record_count;
  int expected_fails;
  int expected_slips;
  logic [DEC_WORD_W-1:0] memory[MemWords];
  dec_job_t case_job[MaxJobs];
  int case_abort[MaxJobs];
  int case_reset[MaxJobs];
  int first_record[MaxJobs + 1];
  int expected_job[MaxRecords];
  string case_buffer[MaxJobs];
  int expected_beats[MaxRecords];
  logic [BEAT_W-1:0] expected_data[MaxRecords][MAX_RECORD_BEATS];

  int errors = 0;
  int records_seen = 0;
  int beat_index = 0;
  int fails_seen = 0;
  int frames_seen = 0;
  int slips_seen = 0;
  longint record_cycles = 0;
  int ready_percent = 100;
  int record_percent = 100;
  int start_percent = 100;
  int latency = 2;
  int reset_window = 3000;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  task automatic load_cases();
    int fd;
    string case_dir;
    logic [31:0] words[16];
    int fields[15];
    logic [SCOUNT_W-1:0] last_index;
    int symbols;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    if (!$value$plusargs("MODE=%s", mode)) $fatal(1, "no +MODE");
    void'($value$plusargs("READY=%d", ready_percent));
    void'($value$plusargs("RECORD_READY=%d", record_percent));
    void'($value$plusargs("START_READY=%d", start_percent));
    void'($value$plusargs("LATENCY=%d", latency));
    void'($value$plusargs("RESET_WINDOW=%d", reset_window));
    if (latency < 1 || latency > MaxLatency) $fatal(1, "latency %0d out of range", latency);

    fd = $fopen({case_dir, "/settings.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open settings");
    for (int index = 0; index < DEC_FORMATS; index++) begin
      for (int word = 0; word < 16; word++) begin
        if ($fscanf(fd, "%h", words[word]) != 1) $fatal(1, "bad format %0d", index);
      end
      formats[index].ctrl = words[0];
      formats[index].pattern = words[1][DEC_PATTERN_MAX-1:0];
      formats[index].align = words[2];
      for (int section = 0; section < DEC_SECTIONS; section++) begin
        formats[index].sections[section].ctrl  = words[4+4*section];
        formats[index].sections[section].dims  = words[5+4*section];
        formats[index].sections[section].split = {words[7+4*section], words[6+4*section]};
      end
    end
    for (int index = 0; index < DEC_CODES; index++) begin
      for (int word = 0; word < 3; word++) begin
        if ($fscanf(fd, "%h", words[word]) != 1) $fatal(1, "bad code %0d", index);
      end
      codes[index].ctrl = words[0];
      codes[index].size = words[1];
      codes[index].list = words[2];
    end
    $fclose(fd);

    $readmemh({case_dir, "/memory.hex"}, memory);

    fd = $fopen({case_dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open jobs");
    if ($fscanf(fd, "%d", job_count) != 1 || job_count > MaxJobs) $fatal(1, "bad job count");
    for (int index = 0; index < job_count; index++) begin
      for (int field = 0; field < 15; field++) begin
        if ($fscanf(fd, "%d", fields[field]) != 1) $fatal(1, "bad job %0d", index);
      end
      if ($fscanf(fd, "%h %d %s", last_index, symbols, case_buffer[index]) != 3) begin
        $fatal(1, "bad job %0d", index);
      end
      case_job[index] = '0;
      case_job[index].stream = DEC_STREAM_W'(fields[0]);
      case_job[index].ch = CH_W'(fields[1]);
      case_job[index].lobe = fields[2][0];
      case_job[index].gen = GEN_W'(fields[3]);
      case_job[index].format = DEC_FORMAT_W'(fields[4]);
      case_job[index].region.base = DEC_WORD_ADDR_W'(fields[5]);
      case_job[index].region.size = DEC_REGION_SIZE_W'(fields[6]);
      case_job[index].start = DEC_SYM_ADDR_W'(fields[7]);
      case_job[index].frame = DEC_FRAME_NUM_W'(fields[8]);
      case_job[index].inverted = fields[9][0];
      case_job[index].polarity = fields[10][0];
      case_job[index].pattern_missed = fields[11][0];
      case_job[index].last_index = last_index;
      case_abort[index] = fields[12];
      case_reset[index] = fields[13];
      case_job[index].first = fields[14][0];
      if (symbols != 0 && case_buffer[index].len() != symbols) $fatal(1, "bad buffer %0d", index);
    end
    $fclose(fd);

    fd = $fopen({case_dir, "/records.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open records");
    if ($fscanf(
            fd, "%d %d %d", record_count, expected_fails, expected_slips
        ) != 3 || record_count > MaxRecords) begin
      $fatal(1, "bad record count");
    end
    for (int index = 0; index < record_count; index++) begin
      if ($fscanf(fd, "%d %d", expected_job[index], expected_beats[index]) != 2) begin
        $fatal(1, "bad record %0d", index);
      end
      for (int beat = 0; beat < expected_beats[index]; beat++) begin
        if ($fscanf(fd, "%h", expected_data[index][beat]) != 1) begin
          $fatal(1, "bad record %0d", index);
        end
      end
    end
    $fclose(fd);
    for (int index = 0, record = 0; index <= job_count; index++) begin
      while (record < record_count && expected_job[record] < index) record++;
      first_record[index] = record;
    end
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // symbol memory with a fixed read latency
  logic [MaxLatency-1:0] read_pipe_valid = '0;
  logic [DEC_WORD_ADDR_W-1:0] read_pipe_addr[MaxLatency];

  always @(posedge clk) begin
    mem_rd_ready <= chance(ready_percent);
    read_pipe_valid <= rst_n ? {read_pipe_valid[MaxLatency-2:0], mem_rd_valid && mem_rd_ready} : '0;
    read_pipe_addr[0] <= mem_rd_addr;
    for (int stage = 1; stage < MaxLatency; stage++) begin
      read_pipe_addr[stage] <= read_pipe_addr[stage-1];
    end
  end

  always_comb begin
    mem_rd_data_valid = read_pipe_valid[latency-1];
    mem_rd_data = mem_rd_data_valid ? memory[read_pipe_addr[latency-1]] : 'x;
  end

  // front: jobs in order, some abandoned in their copy
  int jobs_taken = 0;
  int jobs_copied = 0;
  int jobs_aborted = 0;
  longint accept_cycle = 0;
  longint copy_cycles = 0;

  task automatic check_buffer(input int index);
    string expected;
    logic [3:0] value;
    logic [31:0] word;
    expected = case_buffer[index];
    for (int position = 0; position < expected.len(); position++) begin
      word  = u_dut.u_buffer.g_macros.g_bank[0].g_slice[0].g_256x32.u_macro.storage[position/8];
      value = word[4*(position%8)+:4];
      if (value != 4'(expected.substr(position, position).atohex())) begin
        fail($sformatf(
             "job %0d buffer symbol %0d is %0h, expected %s",
             index,
             position,
             value,
             expected.substr(
                 position, position
             )
             ));
        break;
      end
    end
  endtask

  // core reset in mid-traffic, the next job offered in the first cycle after it
  int resets_done = 0;
  int jobs_cut = 0;
  int reset_record = -1;

  task automatic core_reset(input int index);
    repeat ($urandom_range(reset_window)) @(posedge clk);
    rst_n <= 1'b0;
    job_valid <= 1'b0;
    job_abort <= 1'b0;
    reset_record = first_record[index];
    repeat (3) @(posedge clk);
    if (frames_seen < jobs_copied) begin
      jobs_copied = frames_seen;
      jobs_cut++;
    end
    rst_n <= 1'b1;
    resets_done++;
  endtask

  task automatic run_front();
    for (int index = 0; index < job_count; index++) begin
      if (case_reset[index] != 0) begin
        core_reset(index);
      end else begin
        while (!chance(60)) @(posedge clk);
      end
      job_valid <= 1'b1;
      job <= case_job[index];
      @(posedge clk);
      while (!job_ready) @(posedge clk);
      job_valid <= 1'b0;
      job <= dec_job_t'($urandom());
      accept_cycle = cycle;
      jobs_taken++;
      if (case_abort[index] != 0) begin
        repeat (case_abort[index]) begin
          @(posedge clk);
          if (job_copied) fail($sformatf("job %0d copied before its abort", index));
        end
        job_abort <= 1'b1;
        @(posedge clk);
        job_abort <= 1'b0;
        jobs_aborted++;
      end else if (index + 1 < job_count && case_reset[index+1] != 0) begin
        // the next reset may cut this job anywhere
        jobs_copied++;
      end else begin
        do @(posedge clk); while (!job_copied);
        copy_cycles = cycle - accept_cycle;
        if (mode == "l1c") $display("copy: %0d cycles from the job's acceptance", copy_cycles);
        jobs_copied++;
        repeat (2) @(posedge clk);
        check_buffer(index);
      end
    end
  endtask

  // Viterbi stand-in
  longint engine_cycles = 0;
  longint engine_started = 0;

  typedef enum {
    STAND_IN_VITERBI,
    STAND_IN_LDPC,
    STAND_IN_GF
  } stand_in_t;

  task automatic read_symbol(input stand_in_t engine, input int position, output logic [3:0] value);
    case (engine)
      STAND_IN_LDPC: begin
        ldpc_buf_rd_en   <= 1'b1;
        ldpc_buf_rd_addr <= (DEC_BUF_ADDR_W - 3)'(position / 8);
      end
      STAND_IN_GF: begin
        gf_buf_rd_en   <= 1'b1;
        gf_buf_rd_addr <= (DEC_BUF_ADDR_W - 3)'(position / 8);
      end
      default: begin
        vit_buf_rd_en   <= 1'b1;
        vit_buf_rd_addr <= (DEC_BUF_ADDR_W - 3)'(position / 8);
      end
    endcase
    @(posedge clk);
    ldpc_buf_rd_en <= 1'b0;
    gf_buf_rd_en   <= 1'b0;
    vit_buf_rd_en  <= 1'b0;
    @(negedge clk);
    value = buf_rd_data[4*(position%8)+:4];
    @(posedge clk);
  endtask

  task automatic emit_bits(input stand_in_t engine, input bit values[$]);
    int order[$];
    for (int index = 0; index < values.size(); index++) order.push_back(index);
    order.shuffle();
    foreach (order[slot]) begin
      while (!chance(70)) @(posedge clk);
      case (engine)
        STAND_IN_LDPC: begin
          ldpc_bit_valid <= 1'b1;
          ldpc_bit_addr  <= DEC_PART_BITS_W'(order[slot]);
          ldpc_bit_value <= values[order[slot]];
        end
        STAND_IN_GF: begin
          gf_bit_valid <= 1'b1;
          gf_bit_addr  <= DEC_PART_BITS_W'(order[slot]);
          gf_bit_value <= values[order[slot]];
        end
        default: begin
          vit_bit_valid <= 1'b1;
          vit_bit_addr  <= DEC_PART_BITS_W'(order[slot]);
          vit_bit_value <= values[order[slot]];
        end
      endcase
      @(posedge clk);
      ldpc_bit_valid <= 1'b0;
      gf_bit_valid   <= 1'b0;
      vit_bit_valid  <= 1'b0;
    end
  endtask

  always begin
    int steps;
    int bits;
    int base;
    int cost;
    bit continuous;
    bit zero;
    logic [MetricsW-1:0] metrics;
    logic [3:0] first;
    logic [3:0] second;
    bit values[$];
    @(posedge clk);
    vit_start_ready <= rst_n && chance(start_percent);
    if (vit_start_valid && vit_start_ready) begin
      engine_started = cycle;
      vit_start_ready <= 1'b0;
      steps = int'(vit_start_steps);
      bits = int'(vit_start_bits);
      base = int'(vit_start_base);
      continuous = vit_start_continuous;
      zero = vit_start_zero;
      metrics = vit_start_metrics;
      if (vit_start_code.code_type != CODE_CONV) fail("Viterbi start without a convolutional code");
      fork
        begin : vit_run
          cost   = 0;
          values = {};
          for (int step = 0; step < steps; step++) begin
            read_symbol(STAND_IN_VITERBI, (base + 2 * step) % DEC_BUF_SYMBOLS, first);
            read_symbol(STAND_IN_VITERBI, (base + 2 * step + 1) % DEC_BUF_SYMBOLS, second);
            if (step < bits) values.push_back(first[3] ^ second[3]);
            if (step < (continuous ? bits : steps)) cost += int'(first[3] ^ second[3]);
          end
          if (continuous && !zero) cost += int'(metrics[VIT_SAVE_W-1:0]);
          emit_bits(STAND_IN_VITERBI, values);
          vit_done_valid <= 1'b1;
          vit_done_cost  <= VIT_COST_W'(cost);
          for (int state = 0; state < VIT_STATES; state++) begin
            vit_done_metrics[VIT_SAVE_W*state+:VIT_SAVE_W] <= VIT_SAVE_W'(cost * 3 + state);
          end
          @(posedge clk);
          vit_done_valid <= 1'b0;
          engine_cycles += cycle - engine_started;
        end
        @(negedge rst_n);
      join_any
      disable fork;
      vit_buf_rd_en  <= 1'b0;
      vit_bit_valid  <= 1'b0;
      vit_done_valid <= 1'b0;
    end
  end

  // LDPC stand-in
  always begin
    int columns;
    int rows;
    int base;
    int ones;
    logic [3:0] value;
    bit values[$];
    @(posedge clk);
    ldpc_start_ready <= rst_n && chance(start_percent);
    if (ldpc_start_valid && ldpc_start_ready) begin
      engine_started = cycle;
      ldpc_start_ready <= 1'b0;
      columns = int'(ldpc_start_code.size.columns);
      rows = int'(ldpc_start_code.size.rows);
      base = int'(ldpc_start_base);
      if (ldpc_start_code.ctrl.code_type != CODE_LDPC) fail("LDPC start without a binary code");
      fork
        begin : ldpc_run
          ones   = 0;
          values = {};
          for (int column = 0; column < columns; column++) begin
            read_symbol(STAND_IN_LDPC, (base + column) % DEC_BUF_SYMBOLS, value);
            ones += int'(value[3]);
            if (column < columns - rows) values.push_back(value[3]);
          end
          emit_bits(STAND_IN_LDPC, values);
          ldpc_done_valid <= 1'b1;
          ldpc_done_syndrome_zero <= ones % 2 == 0;
          ldpc_done_iterations <= LDPC_ITER_W'(ones % 31 + 1);
          @(posedge clk);
          ldpc_done_valid <= 1'b0;
          engine_cycles += cycle - engine_started;
        end
        @(negedge rst_n);
      join_any
      disable fork;
      ldpc_buf_rd_en  <= 1'b0;
      ldpc_bit_valid  <= 1'b0;
      ldpc_done_valid <= 1'b0;
    end
  end

  // GF(64) stand-in
  always begin
    int columns;
    int rows;
    int base;
    int ones;
    logic [3:0] value;
    bit values[$];
    @(posedge clk);
    gf_start_ready <= rst_n && chance(start_percent);
    if (gf_start_valid && gf_start_ready) begin
      engine_started = cycle;
      gf_start_ready <= 1'b0;
      columns = int'(gf_start_code.size.columns);
      rows = int'(gf_start_code.size.rows);
      base = int'(gf_start_base);
      if (gf_start_code.ctrl.code_type != CODE_GF64) fail("GF(64) start without a GF(64) code");
      fork
        begin : gf_run
          ones   = 0;
          values = {};
          for (int position = 0; position < GF_BITS * columns; position++) begin
            read_symbol(STAND_IN_GF, (base + position) % DEC_BUF_SYMBOLS, value);
            ones += int'(value[3]);
            if (position < GF_BITS * (columns - rows)) values.push_back(value[3]);
          end
          emit_bits(STAND_IN_GF, values);
          gf_done_valid <= 1'b1;
          gf_done_syndrome_zero <= ones % 3 != 0;
          gf_done_iterations <= LDPC_ITER_W'(ones % 29 + 1);
          @(posedge clk);
          gf_done_valid <= 1'b0;
          engine_cycles += cycle - engine_started;
        end
        @(negedge rst_n);
      join_any
      disable fork;
      gf_buf_rd_en  <= 1'b0;
      gf_bit_valid  <= 1'b0;
      gf_done_valid <= 1'b0;
    end
  end

  // record sink

  always @(posedge clk) begin
    record.ready <= chance(record_percent);
    if (record.valid) record_cycles++;
    if (rst_n && ev_fail) fails_seen++;
    if (rst_n && ev_frame) frames_seen++;
    if (rst_n && ev_slip) slips_seen++;
    if (!rst_n) begin
      beat_index = 0;
      if (reset_record >= 0) records_seen = reset_record;
    end else if (record.valid && record.ready) begin
      if (records_seen >= record_count) begin
        fail("record beyond the expected ones");
      end else begin
        if (record.data !== expected_data[records_seen][beat_index]) begin
          fail($sformatf(
               "record %0d beat %0d is %032h, expected %032h",
               records_seen,
               beat_index,
               record.data,
               expected_data[records_seen][beat_index]
               ));
        end
        if (record.last != (beat_index == expected_beats[records_seen] - 1)) begin
          fail($sformatf("record %0d last on beat %0d", records_seen, beat_index));
        end
      end
      if (record.last) begin
        records_seen++;
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end
  end

  // cycle watchdog, armed once the cases are loaded
  longint watchdog_limit = 0;

  always @(posedge clk) begin
    if (watchdog_limit != 0 && cycle > watchdog_limit) begin
      $fatal(1, "watchdog after %0d cycles", watchdog_limit);
    end
  end

  initial begin
    longint finish_cycle;
    load_cases();
    watchdog_limit = longint'(job_count) * 40000 + 10000;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_front();
    wait (records_seen == record_count && job_ready);
    finish_cycle = cycle;
    repeat (20) @(posedge clk);
    if (records_seen != record_count) fail("records after the last expected one");
    if (frames_seen != jobs_copied) begin
      fail($sformatf("%0d frame events for %0d copied jobs", frames_seen, jobs_copied));
    end
    $display(
        "%0d jobs, %0d copied, %0d abandoned, %0d records, %0d LDPC failures, %0d slips, %0d resets",
        job_count, jobs_copied, jobs_aborted, records_seen, fails_seen, slips_seen, resets_done);
    $display("%0d resets cut a job", jobs_cut);
    if (resets_done == 0 && (fails_seen != expected_fails || slips_seen != expected_slips)) begin
      fail($sformatf(
           "%0d LDPC failures and %0d slips, expected %0d and %0d",
           fails_seen,
           slips_seen,
           expected_fails,
           expected_slips
           ));
    end
    if (mode == "l1c") begin
      $display("decode: %0d cycles from the copy's end to the last record, %0d in the engines",
               finish_cycle - accept_cycle - copy_cycles, engine_cycles);
      $display("records: %0d cycles with a beat offered", record_cycles);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
