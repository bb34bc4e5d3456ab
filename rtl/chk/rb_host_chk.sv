module rb_host_chk
  import rb_pkg::*;
#(
    parameter int unsigned CHANNELS = 80
) (
    input logic clk,
    input logic rst_n,
    input logic rst_pin_n,

    input logic                   s_axil_awready,
    input logic                   s_axil_wready,
    input logic                   s_axil_arready,
    input logic [ AXI_RESP_W-1:0] s_axil_bresp,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [ AXI_RESP_W-1:0] s_axil_rresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,

    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic                  m_axi_bvalid,

    input logic                 ctl_req_valid,
    input logic                 ctl_req_ready,
    input ctl_op_t              ctl_req_op,
    input logic      [CH_W-1:0] ctl_req_ch,
    input chan_cfg_t            ctl_req_cfg,
    input start_t               ctl_req_start,
    input logic                 ctl_resp_valid,
    input cfg_err_t             ctl_resp_err,

    input logic [CHANNELS-1:0] chan_four_quad,

    input logic                            mem_valid,
    input logic                            mem_ready,
    input mem_target_t                     mem_target,
    input logic        [WINDOW_ADDR_W-1:0] mem_addr,
    input logic        [  CODE_WORD_W-1:0] mem_data,

    input logic                       unit_req_valid,
    input logic                       unit_req_ready,
    input reg_unit_t                  unit_sel,
    input logic                       unit_req_write,
    input logic      [REG_ADDR_W-1:0] unit_req_addr,
    input logic      [REG_DATA_W-1:0] unit_req_wdata,
    input logic      [REG_STRB_W-1:0] unit_req_wstrb,
    input logic                       unit_resp_valid
);

  // ports closed in reset
  // the ready outputs are gated with rst_n itself, and the valid outputs come from reset registers,
  // so they fall one cycle after the first reset edge
  a_slave_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_slave_resp_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid);

  // valids low at every edge at which the reset pin is low, before the synchronized reset follows
  a_valid_idle_at_pin :
  assert property (@(posedge clk)
      !rst_pin_n |-> !s_axil_bvalid && !s_axil_rvalid && !m_axi_awvalid && !m_axi_wvalid);

  a_master_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_bready);

  a_master_valid_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid);

  // slave responses held until taken, or until the reset pin clears them
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_pin_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_pin_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  // master requests held until taken, or until the reset pin clears them
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_pin_n)
      m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awid
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_pin_n)
      m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  // burst shape
  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < AXI_LEN_W'(AXI_MAX_BEATS));

  a_burst_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |->
      {1'b0, m_axi_awaddr[AXI_PAGE_W-1:0]} + {1'b0, m_axi_awlen, BEAT_OFFSET_W'(0)} +
      (AXI_PAGE_W + 1)'(BEAT_BYTES) <= (AXI_PAGE_W + 1)'(1 << AXI_PAGE_W));

  a_burst_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awaddr[BEAT_OFFSET_W-1:0] == '0);

  a_burst_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid < AXI_ID_W'(N_HOST_RINGS));

  // write data in AW order; a burst holds whole records
  localparam int unsigned AwSlots = 16;
  localparam int unsigned AwPtrW = $clog2(AwSlots) + 1;

  logic [AXI_ID_W-1:0] aw_id_q[AwSlots];
  logic [AwPtrW-1:0] aw_head_q;
  logic [AwPtrW-1:0] aw_tail_q;
  logic aw_waiting_q;
  logic aw_new;
  logic w_fire;
  logic [REC_LENGTH_W-1:0] record_left_q;
  logic record_start;
  // verilator lint_off UNUSEDSIGNAL
  // the checks read the length, type, channel, generation and sequence fields
  rec_header_t w_header;
  // verilator lint_on UNUSEDSIGNAL
  logic [AXI_ID_W-1:0] w_ring;

  assign aw_new = m_axi_awvalid && !aw_waiting_q;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign record_start = record_left_q == '0;
  assign w_header = rec_header_t'(m_axi_wdata[$bits(rec_header_t)-1:0]);
  assign w_ring = aw_id_q[aw_head_q[AwPtrW-2:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_head_q <= '0;
      aw_tail_q <= '0;
      aw_waiting_q <= 1'b0;
      record_left_q <= '0;
    end else begin
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        aw_id_q[aw_tail_q[AwPtrW-2:0]] <= m_axi_awid;
        aw_tail_q <= aw_tail_q + AwPtrW'(1);
      end
      if (w_fire && m_axi_wlast) aw_head_q <= aw_head_q + AwPtrW'(1);
      if (w_fire)
        record_left_q <= record_start ? w_header.length_beats - REC_LENGTH_W'(1) :
            record_left_q - REC_LENGTH_W'(1);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> aw_head_q != aw_tail_q);

  a_w_record_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && record_start |-> w_header.length_beats != '0);

  a_w_whole_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wlast |->
      (record_start ? w_header.length_beats == REC_LENGTH_W'(1) :
          record_left_q == REC_LENGTH_W'(1)));

  // dump records of one channel and generation leave in sequence order; a start forgets the
  // channel's last record, because four starts bring its generation back to the old value
  logic [CH_W-1:0] w_ch;
  logic start_taken;
  logic [(1<<CH_W)-1:0] seq_seen_q;
  logic [SEQ_W-1:0] last_seq_q[1<<CH_W];
  logic [GEN_W-1:0] last_gen_q[1<<CH_W];
  logic dump_header;
  logic [SEQ_W-1:0] seq_step;

  assign w_ch = w_header.ch;
  assign dump_header = w_fire && record_start && w_ring == AXI_ID_W'(RING_DUMP) &&
      w_header.rec_type == REC_DUMP;
  assign seq_step = w_header.seq - last_seq_q[w_ch];
  assign start_taken = ctl_req_valid && ctl_req_ready && ctl_req_op == CTL_START;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_seen_q <= '0;
    end else begin
      if (start_taken) seq_seen_q[ctl_req_ch] <= 1'b0;
      if (dump_header) begin
        seq_seen_q[w_ch] <= 1'b1;
        last_seq_q[w_ch] <= w_header.seq;
        last_gen_q[w_ch] <= w_header.gen[GEN_W-1:0];
      end
    end
  end

  a_dump_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_header && seq_seen_q[w_ch] && last_gen_q[w_ch] == w_header.gen[GEN_W-1:0] |->
      seq_step != '0 && !seq_step[SEQ_W-1])
  else
    $error(
        "dump of channel %0d left out of order: seq %0d after %0d",
        w_ch,
        w_header.seq,
        last_seq_q[w_ch]
    );

  // progress: while one ring alone has bursts out and the bus keeps every wait within
  // BusStall cycles, each burst is answered by a deadline set at its AW from the beats
  // still to be written ahead of it and its own
  localparam int unsigned BurstFixed = 12;
  localparam int unsigned BeatCycles = 3;
  localparam int unsigned BusStall = 2;
  localparam int unsigned DeadlineW = 16;
  localparam int unsigned StallW = $clog2(BusStall + 1);
  localparam int unsigned BurstCountW = $clog2(AwSlots);

  logic [DeadlineW-1:0] now_q;
  logic [DeadlineW-1:0] deadline_q[AwSlots];
  logic [AwPtrW-1:0] due_head_q;
  logic [DeadlineW-1:0] beats_ahead_q;
  logic [AXI_LEN_W-1:0] burst_beats_q[AwSlots];
  logic [AXI_ID_W-1:0] flight_ring_q;
  logic mixed_q;
  logic unfair_q;
  logic [StallW-1:0] aw_stall_q;
  logic [StallW-1:0] w_stall_q;
  logic [StallW-1:0] b_stall_q;
  logic [BurstCountW-1:0] aw_done_q;
  logic [BurstCountW-1:0] wlast_done_q;
  logic b_fire;
  logic b_due;
  logic in_flight;
  logic [DeadlineW-1:0] time_left;

  assign b_fire = m_axi_bvalid && m_axi_bready && in_flight;
  assign b_due = aw_done_q != '0 && wlast_done_q != '0;
  assign in_flight = due_head_q != aw_tail_q;
  assign time_left = deadline_q[due_head_q[AwPtrW-2:0]] - now_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
      due_head_q <= '0;
      beats_ahead_q <= '0;
      flight_ring_q <= '0;
      mixed_q <= 1'b0;
      unfair_q <= 1'b0;
      aw_stall_q <= '0;
      w_stall_q <= '0;
      b_stall_q <= '0;
      aw_done_q <= '0;
      wlast_done_q <= '0;
    end else begin
      now_q <= now_q + DeadlineW'(1);
      aw_done_q <= aw_done_q + BurstCountW'(m_axi_awvalid && m_axi_awready) - BurstCountW'(b_fire);
      wlast_done_q <= wlast_done_q + BurstCountW'(w_fire && m_axi_wlast) - BurstCountW'(b_fire);
      aw_stall_q <= m_axi_awvalid && !m_axi_awready ? aw_stall_q + StallW'(1) : '0;
      w_stall_q <= m_axi_wvalid && !m_axi_wready ? w_stall_q + StallW'(1) : '0;
      b_stall_q <= b_due && !m_axi_bvalid ? b_stall_q + StallW'(1) : '0;
      beats_ahead_q <= beats_ahead_q + (aw_new ? DeadlineW'(m_axi_awlen) + DeadlineW'(1) : '0) -
          (b_fire ? DeadlineW'(burst_beats_q[due_head_q[AwPtrW-2:0]]) : '0);
      if (aw_new) begin
        deadline_q[aw_tail_q[AwPtrW-2:0]] <= now_q + DeadlineW'(BurstFixed) +
            DeadlineW'(BeatCycles) * (beats_ahead_q + DeadlineW'(m_axi_awlen) + DeadlineW'(1));
        burst_beats_q[aw_tail_q[AwPtrW-2:0]] <= m_axi_awlen + AXI_LEN_W'(1);
        flight_ring_q <= m_axi_awid;
        if (in_flight && m_axi_awid != flight_ring_q) mixed_q <= 1'b1;
      end
      if (b_fire) due_head_q <= due_head_q + AwPtrW'(1);
      if (b_fire && m_axi_bid != flight_ring_q) mixed_q <= 1'b1;
      if (!in_flight && !aw_new) begin
        mixed_q  <= 1'b0;
        unfair_q <= 1'b0;
      end else if (aw_stall_q == StallW'(BusStall) || w_stall_q == StallW'(BusStall) ||
                   b_stall_q == StallW'(BusStall)) begin
        unfair_q <= 1'b1;
      end
    end
  end

  a_burst_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight && !mixed_q && !unfair_q |-> time_left != '0 && !time_left[DeadlineW-1])
  else $error("burst of ring %0d not answered by its deadline", flight_ring_q);

  // channel commands
  a_ctl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_req_valid && !ctl_req_ready |=>
      ctl_req_valid && $stable(
      ctl_req_op
  ) && $stable(
      ctl_req_ch
  ) && $stable(
      ctl_req_cfg
  ) && $stable(
      ctl_req_start
  ));

  // staged memory words
  a_mem_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_valid && !mem_ready |=>
      mem_valid && $stable(
      mem_target
  ) && $stable(
      mem_addr
  ) && $stable(
      mem_data
  ));

  // unit register bus: one access at a time, answered after it was taken
  logic unit_outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) unit_outstanding_q <= 1'b0;
    else if (unit_req_valid && unit_req_ready) unit_outstanding_q <= 1'b1;
    else if (unit_resp_valid) unit_outstanding_q <= 1'b0;
  end

  a_unit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_req_valid && !unit_req_ready |=>
      unit_req_valid && $stable(
      unit_sel
  ) && $stable(
      unit_req_write
  ) && $stable(
      unit_req_addr
  ) && $stable(
      unit_req_wdata
  ) && $stable(
      unit_req_wstrb
  ));

  a_unit_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) unit_outstanding_q |-> !unit_req_valid);

  a_unit_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) unit_resp_valid |-> unit_outstanding_q);

  a_unit_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_req_valid |-> unit_sel < reg_unit_t'(N_REG_UNITS));

  a_unit_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !unit_req_valid);

  // four-quadrant flags move only on an accepted answer, one channel at a time
  a_four_quad_reset :
  assert property (@(posedge clk) !rst_n |=> chan_four_quad == '0);

  a_four_quad_on_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ctl_resp_valid && ctl_resp_err == CFG_OK) |=> $stable(
      chan_four_quad
  ));

  a_four_quad_one_channel :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      chan_four_quad ^ $past(chan_four_quad)
  ));

  a_mem_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_valid |->
      mem_target == MEM_CODE_RAM || mem_target == MEM_SECONDARY || mem_target == MEM_SLOT);

endmodule
