module tb_dec_unit;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_dec_pkg::*;

  localparam int L1Channels = 4;
  localparam int E5Channels = 4;
  localparam int MemWords = 256;
  localparam int Jobs = 16;
  localparam int Channels = L1Channels + E5Channels;
  localparam int FrameLen = 64;
  localparam int Frames = 12;
  localparam int FlushAfter = 5;
  localparam int RecordBeats = MAX_RECORD_BEATS;
  localparam int AnswerLimit = 200;
  localparam int DrainLimit = 20000;
  localparam int HoldLimit = 5000;
  localparam int FlushSettle = 100;

  // word addresses
  localparam int WordFrames = 'h002;
  localparam int WordFlushed = 'h004;
  localparam int FormatBase = 'h040;
  localparam int StreamBase = 'h100;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;
  int     symbol_gap = 8;
  bit     core_reset = 0;
  bit     late_record = 0;
  bit     hold_records = 0;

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
    if (answer_err) begin
      errors++;
      $error("access of word 0x%0h answered with an error", addr);
    end
    rdata = answer_data;
  endtask

  task automatic write_word(input int addr, input logic [31:0] data);
    logic [31:0] rdata;
    access (1, addr, data, rdata);
  endtask

  // expected hard decisions and frame numbers, by frame, numbered when sent
  logic [FrameLen-1:0] expected[$];
  int expected_frame[$];
  int frames_sent = 0;
  int run_frame = 0;

  // records: one frame per record, padded to the ring's record length
  int records = 0;
  int beat = 0;
  logic [FrameLen-1:0] record_bits;
  rec_header_t header;
  dec_rec_time_t time_fields;
  dec_rec_part_t part_fields;

  always @(posedge clk) begin
    record.ready <= !hold_records && $urandom_range(99, 0) < 70;
  end

  always @(posedge clk) begin
    if (rst_n && record.valid && record.ready) begin
      if (record.ring != RING_DEC) begin
        errors++;
        $error("record on ring %0d", record.ring);
      end
      case (beat)
        0: begin
          header = record.data[63:0];
          time_fields = record.data[127:64];
          if (header.rec_type != REC_DEC || header.ch != 0 || header.length_beats != RecordBeats
              || time_fields.part != 0 || !header.flags[1] || header.flags[0]) begin
            errors++;
            $error("record %0d: unexpected header 0x%016h", records, record.data[63:0]);
          end
          if (expected_frame.size() != 0 && time_fields.frame != 16'(expected_frame[0])) begin
            errors++;
            $error("record %0d: frame %0d, expected %0d", records, time_fields.frame,
                   expected_frame[0]);
          end
        end
        1: begin
          part_fields = record.data[63:0];
          if (part_fields.bits != FrameLen || part_fields.format != 0 || part_fields.section != 0) begin
            errors++;
            $error("record %0d: unexpected part word 0x%016h", records, record.data[63:0]);
          end
        end
        2: begin
          record_bits = record.data[FrameLen-1:0];
          if (expected.size() == 0) begin
            errors++;
            $error("record %0d without a frame", records);
          end else if (record_bits !== expected[0]) begin
            errors++;
            $error("record %0d: bits 0x%016h, expected 0x%016h", records, record_bits, expected[0]);
          end
          if (expected.size() != 0) void'(expected.pop_front());
          if (expected_frame.size() != 0) void'(expected_frame.pop_front());
        end
        default: begin
          if (record.data != '0) begin
            errors++;
            $error("record %0d: padding beat %0d not zero", records, beat);
          end
        end
      endcase
      if (record.last != (beat == RecordBeats - 1)) begin
        errors++;
        $error("record %0d: last at beat %0d", records, beat);
      end
      if (record.last) begin
        beat = 0;
        records++;
      end else begin
        beat++;
      end
    end
  end

  // link: one stream, a symbol every few cycles
  task automatic send_frames(input int count);
    logic [FrameLen-1:0] bits;
    sym_item_t item;
    for (int frame = 0; frame < count; frame++) begin
      for (int i = 0; i < FrameLen; i++) begin
        item = '0;
        item.ch = '0;
        item.index = SCOUNT_W'(frames_sent * FrameLen + i);
        item.value = SYM_SUM_W'($urandom_range(20000, 2000));
        bits[i] = $urandom_range(1, 0);
        if (bits[i]) item.value = -item.value;
        symbols.valid <= 1'b1;
        symbols.item  <= item;
        @(posedge clk);
        symbols.valid <= 1'b0;
        repeat (symbol_gap - 1) @(posedge clk);
      end
      expected.push_back(bits);
      expected_frame.push_back(run_frame);
      frames_sent++;
      run_frame++;
    end
  endtask

  initial begin
    logic [31:0] count;
    logic [31:0] flushed;
    regs.req_valid = 1'b0;
    regs.req_write = 1'b0;
    regs.req_addr  = '0;
    regs.req_wdata = '0;
    regs.req_wstrb = '0;
    symbols.valid  = 1'b0;
    symbols.item   = '0;
    void'($value$plusargs("SYMBOL_GAP=%d", symbol_gap));
    core_reset  = $test$plusargs("CORE_RESET");
    late_record = $test$plusargs("LATE_RECORD");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // format 0: counted frames of one uncoded section
    write_word(FormatBase + 0, FrameLen << 4 | 1 << 24);
    write_word(FormatBase + 4, FrameLen << 12);
    write_word(StreamBase + 1, 8 << 16);
    write_word(StreamBase, 1);

    // a core reset in mid-frame, with frames queued, and an access in its first free cycle
    if (core_reset) begin
      fork
        send_frames(FlushAfter);
        begin
          repeat ((FlushAfter - 2) * FrameLen * symbol_gap + $urandom_range(
              FrameLen * symbol_gap, 1
          ))
          @(posedge clk);
          rst_n <= 1'b0;
          repeat (5) @(posedge clk);
          rst_n <= 1'b1;
          write_word(FormatBase + 0, FrameLen << 4 | 1 << 24);
        end
      join
      repeat (1000) @(posedge clk);
      expected.delete();
      expected_frame.delete();
      records = 0;
      beat = 0;
      frames_sent = 0;
      run_frame = 0;
      write_word(FormatBase + 4, FrameLen << 12);
      write_word(StreamBase + 1, 8 << 16);
      write_word(StreamBase, 1);
    end
    send_frames(FlushAfter);

    // a commit flushes the stream, and its frames count from 0 again
    repeat (1000) @(posedge clk);
    if (expected.size() != 0) begin
      errors++;
      $error("%0d frames not decoded before the flush", expected.size());
    end
    write_word(StreamBase, 1);
    run_frame = 0;

    // the record of frame 0 is held at the port after its copy while a second commit flushes
    // the stream, and it still leaves ahead of a run that counts from 0 again
    if (late_record) begin
      hold_records = 1;
      send_frames(1);
      for (int wait_cycles = 0; !record.valid && wait_cycles < HoldLimit; wait_cycles++) begin
        @(posedge clk);
      end
      if (!record.valid) begin
        errors++;
        $error("no record offered for frame 0 of the run");
      end
      write_word(StreamBase + 1, 8 << 16);
      run_frame = 0;
      repeat (FlushSettle) @(posedge clk);
      if (records != FlushAfter) begin
        errors++;
        $error("%0d records before the held one was released", records);
      end
      hold_records = 0;
      send_frames(Frames - FlushAfter - 1);
    end else begin
      send_frames(Frames - FlushAfter);
    end

    for (int wait_cycles = 0; expected.size() != 0 && wait_cycles < DrainLimit; wait_cycles++) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    access (0, WordFrames, '0, count);
    access (0, WordFlushed, '0, flushed);
    if (records != Frames || count != Frames) begin
      errors++;
      $error("%0d records and DEC_FRAMES %0d for %0d frames", records, count, Frames);
    end
    if (flushed != 0) begin
      errors++;
      $error("DEC_FLUSHED %0d with no frame queued at a flush", flushed);
    end
    $display("%0d frames, %0d records", frames_sent, records);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
