module rb_host_dma
  import rb_pkg::*;
#(
    parameter int unsigned RECORD_INPUTS = 1,
    parameter int unsigned FIFO_BEATS    = 256,
    parameter int unsigned OUTSTANDING   = 4,
    parameter int unsigned INDEX_W       = 28
) (
    input logic clk,
    input logic rst_n,

    rb_record_if.sink records[RECORD_INPUTS],

    // verilator lint_off UNUSEDSIGNAL
    // rings without a record input ignore their configuration
    // ring configuration
    input logic [N_HOST_RINGS-1:0]                       ring_enable,
    input logic [N_HOST_RINGS-1:0][      AXI_ADDR_W-1:0] ring_base,
    input logic [N_HOST_RINGS-1:0][RING_SIZE_LOG2_W-1:0] ring_size_log2,
    input logic [N_HOST_RINGS-1:0][         INDEX_W-1:0] ring_rd_index,
    input logic [N_HOST_RINGS-1:0]                       ring_cfg_reset,
    input logic [N_HOST_RINGS-1:0]                       ring_rearm,
    // verilator lint_on UNUSEDSIGNAL

    // ring status
    output logic      [N_HOST_RINGS-1:0][      INDEX_W-1:0] ring_wr_index,
    output logic      [N_HOST_RINGS-1:0]                    ring_stopped,
    output axi_resp_t [N_HOST_RINGS-1:0]                    ring_stop_resp,
    output logic      [N_HOST_RINGS-1:0]                    ring_busy,
    output logic      [N_HOST_RINGS-1:0][EVENT_COUNT_W-1:0] ring_drop_count,
    output logic      [N_HOST_RINGS-1:0][EVENT_COUNT_W-1:0] ring_record_count,
    output logic      [N_HOST_RINGS-1:0]                    ring_advance,
    output logic      [N_HOST_RINGS-1:0]                    ring_drop,
    output logic      [N_HOST_RINGS-1:0]                    ring_error,

    // AXI4 write master
    output logic [   AXI_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic [AXI_CACHE_W-1:0] m_axi_awcache,
    output logic [ AXI_PROT_W-1:0] m_axi_awprot,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ BEAT_BYTES-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    input  logic [   AXI_ID_W-1:0] m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready
);

  localparam int unsigned Rings = RECORD_INPUTS;
  localparam int unsigned RingW = $clog2(N_HOST_RINGS);
  localparam int unsigned RingSlots = 1 << RingW;
  localparam int unsigned JobDepth = 8;
  localparam int unsigned JobPtrW = $clog2(JobDepth) + 1;
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchPtrW = $clog2(PrefetchDepth) + 1;

  // write burst attributes
  localparam logic [AXI_BURST_W-1:0] BurstIncr = AXI_BURST_W'('b01);
  localparam logic [AXI_CACHE_W-1:0] CacheModifiable = AXI_CACHE_W'('b0011);
  localparam logic [AXI_PROT_W-1:0] ProtData = AXI_PROT_W'('b000);

  // ring status padded to every code of the ring number, so that no read passes the array's end
  logic [RingSlots-1:0] burst_ready;
  logic [AXI_ADDR_W-1:0] burst_addr[RingSlots];
  logic [BURST_BEATS_W-1:0] burst_beats[RingSlots];
  // verilator lint_off UNUSEDSIGNAL
  // absent rings never request
  logic [RingSlots-1:0] grant;
  logic [RingSlots-1:0] read_req;
  logic [RingSlots-1:0] read_ack;
  logic [BEAT_W-1:0] read_data[RingSlots];
  logic [N_HOST_RINGS-1:0] resp_valid;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar slot = N_HOST_RINGS; slot < RingSlots; slot++) begin : g_pad
    assign burst_ready[slot] = 1'b0;
    assign burst_addr[slot] = '0;
    assign burst_beats[slot] = '0;
    assign read_ack[slot] = 1'b0;
    assign read_data[slot] = '0;
  end

  // ring writers
  for (genvar ring = 0; ring < N_HOST_RINGS; ring++) begin : g_ring
    if (ring < Rings) begin : g_used
      logic              in_valid_q;
      logic              in_last_q;
      logic              in_match_q;
      logic [BEAT_W-1:0] in_data_q;

      // every beat is registered before admission, because a record's
      // producer may spend most of the period on its way out of its own unit
      assign records[ring].ready = rst_n;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          in_valid_q <= 1'b0;
        end else begin
          in_valid_q <= records[ring].valid;
        end
      end

      always_ff @(posedge clk) begin
        in_last_q  <= records[ring].last;
        in_match_q <= records[ring].ring == ring_id_t'(ring);
        in_data_q  <= records[ring].data;
      end

      rb_host_ring #(
          .FIFO_BEATS (FIFO_BEATS),
          .OUTSTANDING(OUTSTANDING),
          .INDEX_W    (INDEX_W)
      ) u_ring (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_valid     (in_valid_q),
          .in_last      (in_last_q),
          .in_ring_match(in_match_q),
          .in_data      (in_data_q),
          .cfg_enable   (ring_enable[ring]),
          .cfg_base     (ring_base[ring]),
          .cfg_size_log2(ring_size_log2[ring]),
          .cfg_rd_index (ring_rd_index[ring]),
          .cfg_reset    (ring_cfg_reset[ring]),
          .rearm        (ring_rearm[ring]),
          .burst_ready  (burst_ready[ring]),
          .burst_addr   (burst_addr[ring]),
          .burst_beats  (burst_beats[ring]),
          .grant        (grant[ring]),
          .read_req     (read_req[ring]),
          .read_ack     (read_ack[ring]),
          .read_data    (read_data[ring]),
          .resp_valid   (resp_valid[ring]),
          .resp         (axi_resp_t'(m_axi_bresp)),
          .wr_index     (ring_wr_index[ring]),
          .stopped      (ring_stopped[ring]),
          .stop_resp    (ring_stop_resp[ring]),
          .busy         (ring_busy[ring]),
          .drop_count   (ring_drop_count[ring]),
          .record_count (ring_record_count[ring]),
          .advance_event(ring_advance[ring]),
          .drop_event   (ring_drop[ring]),
          .error_event  (ring_error[ring])
      );
    end else begin : g_absent
      assign burst_ready[ring] = 1'b0;
      assign burst_addr[ring] = '0;
      assign burst_beats[ring] = '0;
      assign read_ack[ring] = 1'b0;
      assign read_data[ring] = '0;
      assign ring_wr_index[ring] = '0;
      assign ring_stopped[ring] = 1'b0;
      assign ring_stop_resp[ring] = AXI_OKAY;
      assign ring_busy[ring] = 1'b0;
      assign ring_drop_count[ring] = '0;
      assign ring_record_count[ring] = '0;
      assign ring_advance[ring] = 1'b0;
      assign ring_drop[ring] = 1'b0;
      assign ring_error[ring] = 1'b0;
    end
  end

  // write jobs in address order
  logic [RingW-1:0] job_ring_q[JobDepth];
  logic [BURST_BEATS_W-1:0] job_beats_q[JobDepth];
  logic [JobPtrW-1:0] job_head_q;
  logic [JobPtrW-1:0] job_tail_q;
  logic [JobPtrW-1:0] job_count;
  logic job_push;
  logic job_pop;

  assign job_count = job_tail_q - job_head_q;

  // round-robin burst arbiter
  logic [RingW-1:0] next_ring_q;
  logic pick_valid;
  logic [RingW-1:0] pick;
  logic aw_valid_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [BURST_BEATS_W-1:0] aw_beats_q;
  logic [RingW-1:0] aw_ring_q;

  always_comb begin
    logic [RingW:0] candidate;
    pick_valid = 1'b0;
    pick = '0;
    for (int step = Rings - 1; step >= 0; step--) begin
      candidate = {1'b0, next_ring_q} + (RingW + 1)'(step);
      if (candidate >= (RingW + 1)'(Rings)) candidate = candidate - (RingW + 1)'(Rings);
      if (burst_ready[candidate[RingW-1:0]]) begin
        pick_valid = 1'b1;
        pick = candidate[RingW-1:0];
      end
    end
  end

  assign job_push = pick_valid && !aw_valid_q && job_count < JobPtrW'(JobDepth);

  always_comb begin
    grant = '0;
    if (job_push) grant[pick] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q  <= 1'b0;
      aw_addr_q   <= '0;
      aw_beats_q  <= '0;
      aw_ring_q   <= '0;
      next_ring_q <= '0;
    end else begin
      if (job_push) begin
        aw_valid_q  <= 1'b1;
        aw_addr_q   <= burst_addr[pick];
        aw_beats_q  <= burst_beats[pick];
        aw_ring_q   <= pick;
        next_ring_q <= (int'(pick) + 1 == Rings) ? '0 : pick + RingW'(1);
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awid = AXI_ID_W'(aw_ring_q);
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = AXI_LEN_W'(aw_beats_q - BURST_BEATS_W'(1));
  assign m_axi_awsize = AXI_SIZE_W'($clog2(BEAT_BYTES));
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awcache = CacheModifiable;
  assign m_axi_awprot = ProtData;
  // the valid outputs come from reset registers alone, so the reset tree stays off the output path
  // and they are low from the first cycle after the first reset edge
  assign m_axi_awvalid = aw_valid_q;

  always_ff @(posedge clk) begin
    if (job_push) begin
      job_ring_q[job_tail_q[JobPtrW-2:0]]  <= pick;
      job_beats_q[job_tail_q[JobPtrW-2:0]] <= burst_beats[pick];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_head_q <= '0;
      job_tail_q <= '0;
    end else begin
      if (job_push) job_tail_q <= job_tail_q + JobPtrW'(1);
      if (job_pop) job_head_q <= job_head_q + JobPtrW'(1);
    end
  end

  // beat prefetch
  logic [RingW-1:0] head_ring;
  logic [BURST_BEATS_W-1:0] head_beats;
  logic [BURST_BEATS_W-1:0] beat_index_q;
  logic [PrefetchPtrW-1:0] prefetch_head_q;
  logic [PrefetchPtrW-1:0] prefetch_tail_q;
  logic [PrefetchPtrW-1:0] prefetch_count;
  logic inflight_q;
  logic inflight_last_q;
  logic [RingW-1:0] inflight_ring_q;
  logic want_read;
  logic read_done;
  logic [BEAT_W-1:0] prefetch_data_q[PrefetchDepth];
  logic prefetch_last_q[PrefetchDepth];
  logic w_pop;

  assign head_ring = job_ring_q[job_head_q[JobPtrW-2:0]];
  assign head_beats = job_beats_q[job_head_q[JobPtrW-2:0]];
  assign prefetch_count = prefetch_tail_q - prefetch_head_q;
  assign want_read = job_count != '0 &&
      (prefetch_count + PrefetchPtrW'(inflight_q)) < PrefetchPtrW'(PrefetchDepth);

  always_comb begin
    read_req = '0;
    if (want_read) read_req[head_ring] = 1'b1;
  end

  assign read_done = want_read && read_ack[head_ring];
  assign job_pop   = read_done && beat_index_q == head_beats - BURST_BEATS_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      inflight_q <= 1'b0;
      inflight_last_q <= 1'b0;
      inflight_ring_q <= '0;
    end else begin
      inflight_q <= read_done;
      if (read_done) begin
        inflight_last_q <= job_pop;
        inflight_ring_q <= head_ring;
        beat_index_q <= job_pop ? '0 : beat_index_q + BURST_BEATS_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inflight_q) begin
      prefetch_data_q[prefetch_tail_q[PrefetchPtrW-2:0]] <= read_data[inflight_ring_q];
      prefetch_last_q[prefetch_tail_q[PrefetchPtrW-2:0]] <= inflight_last_q;
    end
  end

  assign w_pop = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_head_q <= '0;
      prefetch_tail_q <= '0;
    end else begin
      if (inflight_q) prefetch_tail_q <= prefetch_tail_q + PrefetchPtrW'(1);
      if (w_pop) prefetch_head_q <= prefetch_head_q + PrefetchPtrW'(1);
    end
  end

  assign m_axi_wvalid = prefetch_head_q != prefetch_tail_q;
  assign m_axi_wdata  = prefetch_data_q[prefetch_head_q[PrefetchPtrW-2:0]];
  assign m_axi_wlast  = prefetch_last_q[prefetch_head_q[PrefetchPtrW-2:0]];
  assign m_axi_wstrb  = '1;

  // responses
  assign m_axi_bready = rst_n;

  always_comb begin
    resp_valid = '0;
    for (int ring = 0; ring < N_HOST_RINGS; ring++) begin
      resp_valid[ring] = m_axi_bvalid && rst_n && m_axi_bid == AXI_ID_W'(ring);
    end
  end

endmodule
