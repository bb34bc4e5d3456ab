// verilator lint_off UNUSEDSIGNAL
// the harness leaves the ring status outputs it does not check unobserved
module rb_host_dma_formal
  import rb_pkg::*;
#(
    parameter int unsigned RING_W       = 2,
    parameter int unsigned RECORD_BEATS = 1,
    parameter int unsigned TAG_W        = 6
) (
    input logic clk,

    // free stimulus: record beats, bus readiness and host reads
    input logic beat_valid,
    input logic record_ch,
    input logic aw_go,
    input logic w_go,
    input logic b_go,
    input logic read_all,

    // the tagged record, taken in reset
    input logic             tag_ch_in,
    input logic [TAG_W-1:0] tag_seq_in
);

  localparam int unsigned RingBeats = 1 << RING_W;
  localparam int unsigned BeatW = RECORD_BEATS > 1 ? $clog2(RECORD_BEATS) : 1;
  localparam int unsigned CountW = 8;
  localparam int unsigned IndexW = 8;
  localparam int unsigned Stall = 2;
  localparam int unsigned Outstanding = 2;
  localparam int unsigned FifoBeats = 8;
  localparam int unsigned InFlight = FifoBeats / 4 + (Outstanding + 1) * ((RingBeats - 1) / RECORD_BEATS) + 1;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  rb_record_if records[1] ();

  logic tag_ch;
  logic [TAG_W-1:0] tag_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_ch  <= tag_ch_in;
      tag_seq <= tag_seq_in;
    end
  end

  logic [    AXI_ID_W-1:0]             awid;
  logic [  AXI_ADDR_W-1:0]             awaddr;
  logic [             7:0]             awlen;
  logic                                awvalid;
  logic [  AXI_DATA_W-1:0]             wdata;
  logic                                wlast;
  logic                                wvalid;
  logic                                bvalid;

  logic [N_HOST_RINGS-1:0][IndexW-1:0] wr_index;
  logic [N_HOST_RINGS-1:0][IndexW-1:0] rd_index;
  logic [N_HOST_RINGS-1:0][      31:0] drop_count;
  logic [N_HOST_RINGS-1:0][      31:0] record_count;
  logic [N_HOST_RINGS-1:0]             ring_drop;

  rb_host_dma #(
      .RECORD_INPUTS(1),
      .FIFO_BEATS   (FifoBeats),
      .OUTSTANDING  (Outstanding),
      .INDEX_W      (IndexW)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .records          (records),
      .ring_enable      (N_HOST_RINGS'(1)),
      .ring_base        ('0),
      .ring_size_log2   ({4{5'(RING_W + 4)}}),
      .ring_rd_index    (rd_index),
      .ring_cfg_reset   ('0),
      .ring_rearm       ('0),
      .ring_wr_index    (wr_index),
      .ring_stopped     (),
      .ring_stop_resp   (),
      .ring_busy        (),
      .ring_drop_count  (drop_count),
      .ring_record_count(record_count),
      .ring_advance     (),
      .ring_drop        (ring_drop),
      .ring_error       (),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (),
      .m_axi_awburst    (),
      .m_axi_awcache    (),
      .m_axi_awprot     (),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (aw_go),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (),
      .m_axi_wlast      (wlast),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (w_go),
      .m_axi_bid        ('0),
      .m_axi_bresp      (2'(AXI_OKAY)),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     ()
  );

  // producer: records of two channels, each numbered per channel, every beat tagged
  logic [BeatW-1:0] beat_q;
  logic record_ch_q;
  logic [TAG_W-1:0] next_seq_q[2];
  logic current_ch;
  logic [TAG_W-1:0] current_seq;
  rec_header_t header;

  assign current_ch  = beat_q == '0 ? record_ch : record_ch_q;
  assign current_seq = next_seq_q[current_ch];

  always_comb begin
    header = '0;
    header.rec_type = REC_DUMP;
    header.ch = CH_W'(current_ch);
    header.seq = SEQ_W'(current_seq);
    header.length_beats = 4'(RECORD_BEATS);
  end

  assign records[0].valid = beat_valid;
  assign records[0].last = beat_q == BeatW'(RECORD_BEATS - 1);
  assign records[0].ring = RING_DUMP;
  assign records[0].data = {
    (BEAT_W - 69 - TAG_W)'(0),
    4'(beat_q),
    current_seq,
    current_ch,
    beat_q == '0 ? 64'(header) : 64'd0
  };

  logic sent_first;
  assign sent_first = rst_n && beat_valid && beat_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      record_ch_q <= 1'b0;
      next_seq_q <= '{default: '0};
    end else if (beat_valid) begin
      beat_q <= records[0].last ? '0 : beat_q + BeatW'(1);
      if (beat_q == '0) record_ch_q <= record_ch;
      if (records[0].last) next_seq_q[current_ch] <= current_seq + TAG_W'(1);
    end
  end

  // bus: each ready or response is withheld for at most Stall cycles
  logic [1:0] aw_wait_q;
  logic [1:0] w_wait_q;
  logic [1:0] b_wait_q;
  logic [CountW-1:0] aw_count_q;
  logic [CountW-1:0] wlast_count_q;
  logic [CountW-1:0] b_count_q;
  logic b_pending;

  assign b_pending = aw_count_q != b_count_q && wlast_count_q != b_count_q;
  assign bvalid = b_pending && b_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_q <= '0;
      w_wait_q <= '0;
      b_wait_q <= '0;
      aw_count_q <= '0;
      wlast_count_q <= '0;
      b_count_q <= '0;
    end else begin
      aw_wait_q <= awvalid && !aw_go ? aw_wait_q + 2'd1 : '0;
      w_wait_q  <= wvalid && !w_go ? w_wait_q + 2'd1 : '0;
      b_wait_q  <= b_pending && !b_go ? b_wait_q + 2'd1 : '0;
      if (awvalid && aw_go) aw_count_q <= aw_count_q + CountW'(1);
      if (wvalid && w_go && wlast) wlast_count_q <= wlast_count_q + CountW'(1);
      if (bvalid) b_count_q <= b_count_q + CountW'(1);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (aw_wait_q < 2'(Stall) || aw_go);
      assume (w_wait_q < 2'(Stall) || w_go);
      assume (b_wait_q < 2'(Stall) || b_go);
    end
  end

  // host reader: frees everything the ring has written, or nothing
  logic [CountW-1:0] issued_q;
  logic [CountW-1:0] written_q;
  logic [CountW-1:0] read_q;
  logic [7:0] len_q[2];
  logic aw_tail_q;
  logic b_head_q;

  always_comb begin
    rd_index = '0;
    rd_index[0] = IndexW'(read_q[RING_W-1:0]);
  end


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
      written_q <= '0;
      read_q <= '0;
      aw_tail_q <= 1'b0;
      b_head_q <= 1'b0;
    end else begin
      if (read_all) read_q <= written_q;
      if (awvalid && aw_go) begin
        issued_q <= issued_q + CountW'(awlen) + CountW'(1);
        len_q[aw_tail_q] <= awlen;
        aw_tail_q <= !aw_tail_q;
      end
      if (bvalid) begin
        written_q <= written_q + CountW'(len_q[b_head_q]) + CountW'(1);
        b_head_q  <= !b_head_q;
      end
    end
  end

`ifndef PROGRESS
  // ring accounting: bursts land where the last one ended, nothing unread is overwritten, and
  // the write index shows exactly the acknowledged beats
  always_comb begin
    if (rst_n) begin
      assert (written_q <= issued_q);
      assert (issued_q - read_q <= CountW'(RingBeats - 1));
      assert (wr_index[0] == IndexW'(written_q[RING_W-1:0]));
      if (awvalid) assert (awaddr[RING_W+3:4] == issued_q[RING_W-1:0]);
      if (awvalid) assert (awid == '0);
    end
  end

  // write data: whole records, beats in order and never mixed
  logic [BeatW-1:0] w_beat_q;
  logic w_ch_q;
  logic [TAG_W-1:0] w_seq_q;
  rec_header_t w_header;
  logic w_first;
  logic w_ch;
  logic [TAG_W-1:0] w_seq;

  assign w_header = rec_header_t'(wdata[63:0]);
  assign w_first = w_beat_q == '0;
  assign w_ch = wdata[64];
  assign w_seq = wdata[65+:TAG_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat_q <= '0;
      w_ch_q   <= 1'b0;
      w_seq_q  <= '0;
    end else if (wvalid && w_go) begin
      w_beat_q <= w_beat_q == BeatW'(RECORD_BEATS - 1) ? '0 : w_beat_q + BeatW'(1);
      if (w_first) begin
        w_ch_q  <= w_ch;
        w_seq_q <= w_seq;
      end
    end
  end

  always_comb begin
    if (rst_n && wvalid) begin
      assert (wdata[65+TAG_W+:BeatW] == w_beat_q);
      if (wlast) assert (w_beat_q == BeatW'(RECORD_BEATS - 1));
      if (w_first) begin
        assert (w_header.length_beats == 4'(RECORD_BEATS));
      end else begin
        assert (w_ch == w_ch_q);
        assert (w_seq == w_seq_q);
      end
    end
  end

  // the tagged record: sent once, then dropped at admission or written once, and never
  // overtaken by a later record of its channel
  logic tag_first;
  logic tag_sent_q;
  logic tag_sent_now_q;
  logic tag_admitted_q;
  logic tag_dropped_q;
  logic tag_written_q;
  logic w_tag_ch;

  assign tag_first = sent_first && record_ch == tag_ch && next_seq_q[tag_ch] == tag_seq;
  assign w_tag_ch  = rst_n && wvalid && w_go && w_first && w_ch == tag_ch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_sent_q <= 1'b0;
      tag_sent_now_q <= 1'b0;
      tag_admitted_q <= 1'b0;
      tag_dropped_q <= 1'b0;
      tag_written_q <= 1'b0;
    end else begin
      // a beat is registered at the ring input and admitted a cycle later, and the drop
      // event follows its admission by a cycle
      tag_sent_now_q <= tag_first;
      tag_admitted_q <= tag_sent_now_q;
      if (tag_first) tag_sent_q <= 1'b1;
      if (tag_admitted_q && ring_drop[0]) tag_dropped_q <= 1'b1;
      if (w_tag_ch && w_seq == tag_seq) tag_written_q <= 1'b1;
    end
  end

  always_comb begin
    if (w_tag_ch) begin
      if (w_seq == tag_seq) assert (tag_sent_q && !tag_dropped_q && !tag_written_q);
      if (w_seq > tag_seq) assert (tag_written_q || tag_dropped_q);
    end
  end

  // record accounting: every record sent is delivered, dropped and counted, or still held
  logic [CountW-1:0] sent_q;
  logic [CountW-1:0] gone;

  assign gone = CountW'(drop_count[0]) + CountW'(record_count[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) sent_q <= '0;
    else if (sent_first) sent_q <= sent_q + CountW'(1);
  end

  always_comb begin
    if (rst_n) begin
      assert (gone <= sent_q);
      assert (sent_q - gone <= CountW'(InFlight));
    end
  end
`endif

  // progress: with the bus fair, each burst is answered by a deadline set at its AW from
  // the beats still to be written ahead of it and its own
  localparam int unsigned BurstFixed = 12;
  localparam int unsigned BeatCycles = 3;

  logic [CountW-1:0] now_q;
  logic [CountW-1:0] deadline_q[4];
  logic [7:0] burst_beats_q[4];
  logic [2:0] due_head_q;
  logic [2:0] due_tail_q;
  logic [CountW-1:0] beats_ahead_q;
  logic aw_waiting_q;
  logic aw_new;

  assign aw_new = awvalid && !aw_waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
      due_head_q <= '0;
      due_tail_q <= '0;
      beats_ahead_q <= '0;
      aw_waiting_q <= 1'b0;
    end else begin
      now_q <= now_q + CountW'(1);
      aw_waiting_q <= awvalid && !aw_go;
      beats_ahead_q <= beats_ahead_q + (aw_new ? CountW'(awlen) + CountW'(1) : '0) -
          (bvalid ? CountW'(burst_beats_q[due_head_q[1:0]]) : '0);
      if (aw_new) begin
        deadline_q[due_tail_q[1:0]] <= now_q + CountW'(BurstFixed) +
            CountW'(BeatCycles) * (beats_ahead_q + CountW'(awlen) + CountW'(1));
        burst_beats_q[due_tail_q[1:0]] <= awlen + 8'd1;
        due_tail_q <= due_tail_q + 3'd1;
      end
      if (bvalid) due_head_q <= due_head_q + 3'd1;
    end
  end

`ifdef PROGRESS
  always_comb begin
    if (rst_n && due_head_q != due_tail_q) begin
      assert (due_tail_q - due_head_q <= 3'(2));
      assert (now_q < deadline_q[due_head_q[1:0]]);
    end
  end
`endif

`ifndef PROGRESS
  // the interesting cases are reached
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (tag_written_q && issued_q - read_q == CountW'(RingBeats - 1));
      cover (issued_q >= CountW'(RingBeats));
      cover (tag_dropped_q);
      cover (w_tag_ch && w_seq > tag_seq && tag_dropped_q);
    end
  end
`endif

endmodule
// verilator lint_on UNUSEDSIGNAL
