module tb_dec_burst;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_dec_pkg::*;

  localparam int L1Channels = 48;
  localparam int E5Channels = 32;
  localparam int MemWords = 2048;
  localparam int Jobs = 128;
  localparam int Channels = L1Channels + E5Channels;
  localparam int RecordBeats = MAX_RECORD_BEATS;
  localparam int AnswerLimit = 200;
  localparam int MaxEntries = 1024;

  // frames: B1C-like on L1, B2a-like on E5
  localparam int L1FrameLen = 1800;
  localparam int L1Uncoded = 72;
  localparam int L1Rows = 36;
  localparam int L1Columns = 48;
  localparam logic [63:0] L1RowMask = 64'h0_9249_2492;
  localparam int E5FrameLen = 600;
  localparam int E5Uncoded = 24;
  localparam int E5Coded = 576;
  localparam int L1RegionWords = 32;
  localparam int E5RegionWords = 13;
  localparam int IterLimit = 20;
  localparam int L1Format = 0;
  localparam int E5Format = 1;

  // the specification's decode latency, 200 ms at 409.2 MHz
  localparam longint LatencyLimit = 81_840_000;

  // word addresses
  localparam int WordError = 'h001;
  localparam int WordFrames = 'h002;
  localparam int WordDrops = 'h003;
  localparam int WordFails = 'h006;
  localparam int FormatBase = 'h040;
  localparam int CodeBase = 'h0C0;
  localparam int StreamBase = 'h100;
  localparam int CodeMemBase = 'h8000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;
  int     symbol_gap = 4;
  int     l1_streams = L1Channels;
  int     e5_streams = E5Channels;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  rb_sym_if symbols ();
  rb_reg_if regs ();
  rb_record_if record ();

  logic irq_drop;
  logic irq_cfg_error;

  rb_dec #(
      .L1_CHANNELS(L1Channels),
      .E5_CHANNELS(E5Channels),
      .MEM_WORDS  (MemWords),
      .JOBS       (Jobs)
  ) u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .symbols       (symbols),
      .regs          (regs),
      .record        (record),
      .chan_four_quad('0),
      .irq_drop      (irq_drop),
      .irq_cfg_error (irq_cfg_error)
  );

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  // register accesses
  bit answered;
  logic answer_err;
  logic [31:0] answer_data;

  always @(posedge clk) begin
    if (rst_n && regs.resp_valid) begin
      answered = 1;
      answer_err = regs.resp_err;
      answer_data = regs.resp_rdata;
    end
  end

  task automatic access (input bit write, input int addr, input logic [31:0] data,
                         output logic [31:0] rdata);
    int waited;
    regs.req_valid <= 1'b1;
    regs.req_write <= write;
    regs.req_addr  <= 16'(addr);
    regs.req_wdata <= data;
    regs.req_wstrb <= 4'hF;
    @(posedge clk);
    while (!regs.req_ready) @(posedge clk);
    answered = 0;
    regs.req_valid <= 1'b0;
    waited = 0;
    @(posedge clk);
    while (!answered) begin
      waited++;
      if (waited > AnswerLimit) $fatal(1, "no answer to the access of word 0x%0h", addr);
      @(posedge clk);
    end
    if (answer_err) fail($sformatf("access of word 0x%0h answered with an error", addr));
    rdata = answer_data;
  endtask

  task automatic write_word(input int addr, input logic [31:0] data);
    logic [31:0] rdata;
    access (1, addr, data, rdata);
  endtask

  task automatic read_word(input int addr, output logic [31:0] data);
    access (0, addr, '0, data);
  endtask

  // interrupts
  int drops = 0;
  int refusals = 0;

  always @(posedge clk) begin
    if (rst_n && irq_drop) drops++;
    if (rst_n && irq_cfg_error) refusals++;
  end

  // codes
  int code_base[3];

  task automatic load_codes(input string case_dir);
    int fd;
    int count;
    int entry;
    int value;
    fd = $fopen({case_dir, "/codes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open codes");
    if ($fscanf(fd, "%d %d %d", code_base[0], code_base[1], code_base[2]) != 3) begin
      $fatal(1, "bad codes line");
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/entries.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open entries");
    if ($fscanf(fd, "%d", count) != 1 || count > MaxEntries) $fatal(1, "bad entry count");
    for (int index = 0; index < count; index++) begin
      if ($fscanf(fd, "%h %h", entry, value) != 2) $fatal(1, "bad entry line %0d", index);
      write_word(CodeMemBase + entry, value);
    end
    $fclose(fd);
  endtask

  task automatic write_code(input int slot, input int n, input int m, input int base);
    write_word(CodeBase + 4 * slot, 32'(CODE_GF64));
    write_word(CodeBase + 4 * slot + 1, n | m << 16);
    write_word(CodeBase + 4 * slot + 2, base | IterLimit << 16);
  endtask

  // formats: an uncoded part, then the interleaver
  task automatic write_formats();
    int word;
    word = FormatBase + 16 * L1Format;
    write_word(word, L1FrameLen << 4 | 2 << 24);
    write_word(word + 4, L1Uncoded << 12);
    write_word(word + 8, 1 | 1 << 2 | 1 << 3 | 1 << 4 | 0 << 5 | 1 << 8);
    write_word(word + 9, L1Rows | L1Columns << 16);
    write_word(word + 10, L1RowMask[31:0]);
    write_word(word + 11, L1RowMask[63:32]);
    word = FormatBase + 16 * E5Format;
    write_word(word, E5FrameLen << 4 | 2 << 24);
    write_word(word + 4, E5Uncoded << 12);
    write_word(word + 8, 1 | 2 << 5);
    write_word(word + 9, 1 | E5Coded << 16);
  endtask

  // records expected, in job order
  typedef struct {
    int ch;
    int part;
    int kind;
    int bits;
    int section;
    int codeword;
    bit last;
  } part_t;

  part_t  expected      [       $];
  longint last_symbol_at[Channels];
  longint latency       [Channels];
  bit     frame_done    [Channels];
  int     channel_parts [Channels];

  task automatic expect_frame(input int ch);
    if (ch < L1Channels) begin
      expected.push_back('{ch, 0, 0, L1Uncoded, 0, 0, 1'b0});
      expected.push_back('{ch, 1, 3, 600, 1, 0, 1'b0});
      expected.push_back('{ch, 2, 3, 264, 1, 1, 1'b1});
      channel_parts[ch] = 3;
    end else begin
      expected.push_back('{ch, 0, 0, E5Uncoded, 0, 0, 1'b0});
      expected.push_back('{ch, 1, 3, 288, 1, 0, 1'b1});
      channel_parts[ch] = 2;
    end
  endtask

  // records
  int records = 0;
  int beat = 0;
  int unconverged = 0;
  int codewords = 0;
  int iterations_total = 0;
  rec_header_t header;
  dec_rec_time_t time_fields;
  dec_rec_part_t part_fields;
  part_t want;

  always @(posedge clk) begin
    record.ready <= $urandom_range(99) < 90;
  end

  always @(posedge clk) begin
    if (rst_n && record.valid && record.ready) begin
      if (record.ring != RING_DEC) fail($sformatf("record on ring %0d", record.ring));
      if (beat == 0) begin
        header = record.data[63:0];
        time_fields = record.data[127:64];
      end
      if (beat == 1) begin
        part_fields = record.data[63:0];
        if (expected.size() == 0) begin
          fail($sformatf("record %0d with none expected", records));
        end else begin
          want = expected.pop_front();
          if (header.rec_type != REC_DEC || int'(header.ch) != want.ch ||
              header.length_beats != RecordBeats || header.flags[0] ||
              header.flags[1] != want.last || time_fields.frame != 0 ||
              int'(time_fields.part) != want.part || int'(time_fields.kind) != want.kind ||
              int'(part_fields.bits) != want.bits || int'(part_fields.section) != want.section ||
              int'(part_fields.codeword) != want.codeword) begin
            fail($sformatf(
                 "record %0d: channel %0d part %0d kind %0d, %0d bits, expected channel %0d part %0d",
                 records,
                 header.ch,
                 time_fields.part,
                 time_fields.kind,
                 part_fields.bits,
                 want.ch,
                 want.part
                 ));
          end
          if (time_fields.last_index != SCOUNT_W'(want.ch < L1Channels ? L1FrameLen - 1 :
                                                   E5FrameLen - 1)) begin
            fail($sformatf("record %0d: last index %0d", records, time_fields.last_index));
          end
          if (want.kind == 3) begin
            codewords++;
            iterations_total += int'(part_fields.iterations);
            if (!part_fields.syndrome_zero) unconverged++;
          end
        end
      end
      if (record.last != (beat == RecordBeats - 1))
        fail($sformatf("record %0d: last at beat %0d", records, beat));
      if (record.last) begin
        if (header.flags[1] && int'(header.ch) < Channels) begin
          latency[header.ch] = cycle - last_symbol_at[header.ch];
          frame_done[header.ch] = 1'b1;
        end
        beat = 0;
        records++;
      end else begin
        beat++;
      end
    end
  end

  // link: every stream's frame, all ending together
  task automatic send_symbol(input int ch, input int index);
    sym_item_t item;
    item = '0;
    item.ch = CH_W'(ch);
    item.index = SCOUNT_W'(index);
    item.value = SYM_SUM_W'($urandom_range(20000, 2000));
    if ($urandom_range(1)) item.value = -item.value;
    symbols.valid <= 1'b1;
    symbols.item  <= item;
    @(posedge clk);
    last_symbol_at[ch] = cycle;
    symbols.valid <= 1'b0;
    repeat (symbol_gap - 1) @(posedge clk);
  endtask

  function automatic bit stream_used(input int ch);
    return ch < l1_streams || (ch >= L1Channels && ch < L1Channels + e5_streams);
  endfunction

  task automatic send_frames();
    for (int position = 0; position < L1FrameLen; position++) begin
      for (int ch = 0; ch < Channels; ch++) begin
        if (!stream_used(ch)) continue;
        if (ch < L1Channels) begin
          send_symbol(ch, position);
        end else if (position >= L1FrameLen - E5FrameLen) begin
          send_symbol(ch, position - (L1FrameLen - E5FrameLen));
        end
      end
    end
  endtask

  initial begin
    string case_dir;
    logic [31:0] frames;
    logic [31:0] fails;
    logic [31:0] dropped;
    logic [31:0] error_word;
    longint sent_at;
    longint longest;
    int frames_used;
    int region;
    regs.req_valid = 1'b0;
    regs.req_write = 1'b0;
    regs.req_addr  = '0;
    regs.req_wdata = '0;
    regs.req_wstrb = '0;
    symbols.valid  = 1'b0;
    symbols.item   = '0;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    void'($value$plusargs("SYMBOL_GAP=%d", symbol_gap));
    void'($value$plusargs("L1_STREAMS=%d", l1_streams));
    void'($value$plusargs("E5_STREAMS=%d", e5_streams));
    longest = 0;
    frames_used = 0;
    region = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // codes, formats and streams
    load_codes(case_dir);
    write_code(0, 200, 100, code_base[0]);
    write_code(1, 88, 44, code_base[1]);
    write_code(2, 96, 48, code_base[2]);
    write_formats();
    for (int ch = 0; ch < Channels; ch++) begin
      int words;
      int format;
      if (!stream_used(ch)) continue;
      words  = ch < L1Channels ? L1RegionWords : E5RegionWords;
      format = ch < L1Channels ? L1Format : E5Format;
      write_word(StreamBase + 4 * ch + 1, region | words << 16);
      write_word(StreamBase + 4 * ch, 1 | format << 1);
      region += words;
      expect_frame(ch);
      frames_used++;
    end
    if (region > MemWords) $fatal(1, "regions of %0d words exceed the symbol memory", region);
    read_word(WordError, error_word);
    if (refusals != 0 || error_word != 0) begin
      $fatal(1, "%0d commits refused, DEC_ERROR 0x%0h", refusals, error_word);
    end

    // symbols, then records until every frame has its last record
    send_frames();
    sent_at = cycle;
    $display("%0d frames sent by cycle %0d", frames_used, sent_at);
    while (expected.size() != 0 && cycle - sent_at < LatencyLimit + 1_000_000) begin
      repeat (1000) @(posedge clk);
    end
    repeat (100) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d records missing", expected.size()));

    for (int ch = 0; ch < Channels; ch++) begin
      if (!stream_used(ch)) continue;
      if (!frame_done[ch]) begin
        fail($sformatf("channel %0d: no last record", ch));
      end else begin
        $display("channel %0d: %0d records, latency %0d cycles (%0.2f ms)", ch, channel_parts[ch],
                 latency[ch], latency[ch] / 409.2e3);
        if (latency[ch] > longest) longest = latency[ch];
        if (latency[ch] > LatencyLimit) begin
          fail($sformatf("channel %0d: latency %0d cycles, limit %0d", ch, latency[ch], LatencyLimit
               ));
        end
      end
    end

    read_word(WordFrames, frames);
    read_word(WordFails, fails);
    read_word(WordDrops, dropped);
    if (frames != frames_used || dropped != 0 || drops != 0) begin
      fail($sformatf(
           "DEC_FRAMES %0d, DEC_DROPS %0d, %0d drop pulses for %0d frames",
           frames,
           dropped,
           drops,
           frames_used
           ));
    end
    if (fails != unconverged) begin
      fail($sformatf("DEC_FAILS %0d, %0d records without a zero syndrome", fails, unconverged));
    end
    $display(
        "%0d frames, %0d records, %0d codewords, %0d ended at the limit, %0d iterations in all",
        frames_used, records, codewords, unconverged, iterations_total);
    $display("longest latency from a frame's last symbol to its last record: %0d cycles (%0.2f ms)",
             longest, longest / 409.2e3);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
