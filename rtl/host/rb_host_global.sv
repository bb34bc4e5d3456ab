module rb_host_global
  import rb_pkg::*;
#(
    parameter int unsigned L1_CHANNELS   = 48,
    parameter int unsigned E5_CHANNELS   = 32,
    parameter int unsigned LANES         = 8,
    parameter int unsigned RECORD_INPUTS = 1,
    parameter int unsigned INDEX_W       = 28
) (
    input logic clk,
    input logic rst_n,

    // an access to the global range, by the byte offset's bits 11:2; a write is performed in
    // the cycle in which write is high, and write_error answers it in the next
    input  logic [GLOBAL_INDEX_W-1:0] global_index,
    input  logic                      write,
    input  logic [    REG_DATA_W-1:0] data,
    input  logic [    REG_STRB_W-1:0] write_strobe,
    output logic [    REG_DATA_W-1:0] read_data,
    output logic                      write_error,
    output logic                      e5_refuse,

    // command status and interrupts
    input  logic                         cmd_outstanding,
    input  ctl_op_t                      cmd_op,
    input  logic     [         CH_W-1:0] cmd_chan,
    input  cfg_err_t                     cmd_error,
    input  logic     [EVENT_COUNT_W-1:0] refused_count,
    input  logic     [        N_IRQ-1:0] irq_raw,
    output logic     [        N_IRQ-1:0] irq_enable,
    output logic     [        N_IRQ-1:0] irq_clear,

    // global inputs and outputs
    input  logic                                        e5_active,
    input  logic                                        snapshot_active,
    input  logic     [EVENT_COUNT_W-1:0]                late_count,
    input  logic     [EVENT_COUNT_W-1:0]                overrun_count,
    input  logic                                        fe_configured,
    input  e5_mode_t                                    fe_e5_mode,
    input  logic     [EVENT_COUNT_W-1:0]                l1_drop_count,
    input  logic     [EVENT_COUNT_W-1:0]                e5_drop_count,
    input  logic     [    N_STREAMS-1:0][ SCOUNT_W-1:0] stream_written,
    input  logic     [    N_STREAMS-1:0][   TICK_W-1:0] stream_origin,
    input  logic     [    N_STREAMS-1:0]                stream_running,
    output logic                                        enable,
    output e5_mode_t                                    e5_mode,
    output logic                                        e5_mode_change,
    output logic     [    N_STREAMS-1:0][IF_RATE_W-1:0] if_rate,

    // host ring configuration and status
    output logic      [N_HOST_RINGS-1:0]                       ring_enable,
    output logic      [N_HOST_RINGS-1:0][      AXI_ADDR_W-1:0] ring_base,
    output logic      [N_HOST_RINGS-1:0][RING_SIZE_LOG2_W-1:0] ring_size_log2,
    output logic      [N_HOST_RINGS-1:0][         INDEX_W-1:0] ring_rd_index,
    output logic      [N_HOST_RINGS-1:0]                       ring_cfg_reset,
    output logic      [N_HOST_RINGS-1:0]                       ring_rearm,
    input  logic      [N_HOST_RINGS-1:0][         INDEX_W-1:0] ring_wr_index,
    input  logic      [N_HOST_RINGS-1:0]                       ring_stopped,
    input  axi_resp_t [N_HOST_RINGS-1:0]                       ring_stop_resp,
    input  logic      [N_HOST_RINGS-1:0]                       ring_busy,
    input  logic      [N_HOST_RINGS-1:0][   EVENT_COUNT_W-1:0] ring_drop_count,
    input  logic      [N_HOST_RINGS-1:0][   EVENT_COUNT_W-1:0] ring_record_count
);

  localparam logic [REG_DATA_W-1:0] IdValue = 'h5242_4753;
  localparam logic [REG_DATA_W-1:0] VersionValue = 'h0001_0000;
  localparam logic [RING_SIZE_LOG2_W-1:0] MinSizeLog2 = RING_SIZE_LOG2_W'(12);

  // build word fields
  localparam int unsigned BuildChannelW = 8;
  localparam int unsigned BuildCountW = 4;

  // ring words
  localparam int unsigned RingSelW = $clog2(N_HOST_RINGS);
  localparam int unsigned RingBaseAlignW = 12;
  localparam int unsigned RingBaseLoW = REG_DATA_W - RingBaseAlignW;
  localparam int unsigned RingBaseHiW = AXI_ADDR_W - REG_DATA_W;
  localparam int unsigned RingEnableBit = 0;
  localparam int unsigned RingRearmBit = 1;

  // stream and rate words
  localparam int unsigned StreamSelW = $clog2(N_STREAMS);
  localparam int unsigned StreamWordW = 2;
  localparam int unsigned StreamCountHiW = SCOUNT_W - REG_DATA_W;
  localparam int unsigned IfRateHiW = IF_RATE_W - REG_DATA_W;

  localparam logic [StreamWordW-1:0] StreamCountLo = StreamWordW'(0);
  localparam logic [StreamWordW-1:0] StreamCountHi = StreamWordW'(1);
  localparam logic [StreamWordW-1:0] StreamOriginLo = StreamWordW'(2);

  function automatic logic [REG_DATA_W-1:0] merge_bytes(logic [REG_DATA_W-1:0] old_value,
                                                        logic [REG_DATA_W-1:0] new_value,
                                                        logic [REG_STRB_W-1:0] strobe);
    logic [REG_DATA_W-1:0] result;
    for (int lane = 0; lane < REG_STRB_W; lane++) begin
      result[BYTE_W*lane+:BYTE_W] = strobe[lane] ? new_value[BYTE_W*lane+:BYTE_W] :
          old_value[BYTE_W*lane+:BYTE_W];
    end
    return result;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // each merged word is wider than the field that it updates
  function automatic logic [RingBaseLoW-1:0] merge_base(logic [RingBaseLoW-1:0] old_value,
                                                        logic [REG_DATA_W-1:0] new_value,
                                                        logic [REG_STRB_W-1:0] strobe);
    logic [REG_DATA_W-1:0] merged;
    merged = merge_bytes({old_value, RingBaseAlignW'(0)}, new_value, strobe);
    return merged[REG_DATA_W-1:RingBaseAlignW];
  endfunction

  function automatic logic [IfRateHiW-1:0] merge_half(logic [IfRateHiW-1:0] old_value,
                                                      logic [REG_DATA_W-1:0] new_value,
                                                      logic [REG_STRB_W-1:0] strobe);
    logic [REG_DATA_W-1:0] merged;
    merged = merge_bytes(REG_DATA_W'(old_value), new_value, strobe);
    return merged[IfRateHiW-1:0];
  endfunction

  function automatic logic [INDEX_W-1:0] merge_index(
      logic [INDEX_W-1:0] old_value, logic [REG_DATA_W-1:0] new_value,
      logic [REG_STRB_W-1:0] strobe, logic [RING_SIZE_LOG2_W-1:0] size_log2);
    logic [REG_DATA_W-1:0] merged;
    merged = merge_bytes({old_value, BEAT_OFFSET_W'(0)}, new_value, strobe);
    return merged[REG_DATA_W-1:BEAT_OFFSET_W] &
        ~({INDEX_W{1'b1}} << (size_log2 - RING_SIZE_LOG2_W'(BEAT_OFFSET_W)));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic enable_q;
  e5_mode_t e5_mode_q;
  logic e5_change_q;
  logic [N_STREAMS-1:0][IF_RATE_W-1:0] if_rate_q;
  logic [N_STREAMS-1:0][REG_DATA_W-1:0] if_rate_lo_q;
  logic [N_IRQ-1:0] irq_enable_q;
  logic [N_HOST_RINGS-1:0] ring_enable_q;
  logic [N_HOST_RINGS-1:0][RingBaseLoW-1:0] ring_base_lo_q;
  logic [N_HOST_RINGS-1:0][RingBaseHiW-1:0] ring_base_hi_q;
  logic [N_HOST_RINGS-1:0][RING_SIZE_LOG2_W-1:0] ring_size_q;
  logic [N_HOST_RINGS-1:0][INDEX_W-1:0] ring_rd_q;
  logic [N_HOST_RINGS-1:0] ring_cfg_reset_q;
  logic [N_HOST_RINGS-1:0] ring_rearm_q;
  logic error_q;
  logic ring_access;
  logic [RING_REG_W+RingSelW-1:0] ring_offset;
  logic [RingSelW-1:0] ring_sel;
  logic [RING_REG_W-1:0] ring_reg;
  logic [StreamSelW-1:0] stream_sel;
  logic [StreamWordW-1:0] stream_word;
  logic [StreamSelW-1:0] rate_sel;
  logic rate_high;

  // the ring blocks start at GLOBAL_RING, which is not a multiple of their total span
  assign ring_access = global_index >= GLOBAL_RING && global_index <= GLOBAL_RING_LAST;
  assign ring_offset = (RING_REG_W + RingSelW)'(global_index - GLOBAL_RING);
  assign ring_sel = ring_offset[RING_REG_W+:RingSelW];
  assign ring_reg = ring_offset[RING_REG_W-1:0];
  assign stream_sel = global_index[StreamWordW+:StreamSelW];
  assign stream_word = global_index[StreamWordW-1:0];
  assign rate_sel = global_index[1+:StreamSelW];
  assign rate_high = global_index[0];

  // read data
  always_comb begin
    read_data = '0;
    if (ring_access) begin
      // the ring count is not a power of two, so the ring is chosen by comparison
      for (int ring = 0; ring < N_HOST_RINGS; ring++) begin
        if (ring_sel == RingSelW'(ring)) begin
          case (ring_reg)
            RING_REG_BASE_LO: read_data = {ring_base_lo_q[ring], RingBaseAlignW'(0)};
            RING_REG_BASE_HI: read_data = REG_DATA_W'(ring_base_hi_q[ring]);
            RING_REG_SIZE: read_data = REG_DATA_W'(ring_size_q[ring]);
            RING_REG_WR_INDEX: read_data = {ring_wr_index[ring], BEAT_OFFSET_W'(0)};
            RING_REG_RD_INDEX: read_data = {ring_rd_q[ring], BEAT_OFFSET_W'(0)};
            RING_REG_CTRL: read_data = REG_DATA_W'(ring_enable_q[ring]);
            RING_REG_STATUS:
            read_data = REG_DATA_W'({ring_busy[ring], ring_stop_resp[ring], ring_stopped[ring]});
            RING_REG_DROP_COUNT: read_data = ring_drop_count[ring];
            RING_REG_RECORD_COUNT: read_data = ring_record_count[ring];
            default: read_data = '0;
          endcase
        end
      end
    end else if (global_index >= GLOBAL_STREAM && global_index <= GLOBAL_STREAM_LAST) begin
      case (stream_word)
        StreamCountLo: read_data = stream_written[stream_sel][REG_DATA_W-1:0];
        StreamCountHi:
        read_data = {
          stream_running[stream_sel],
          (REG_DATA_W - 1 - StreamCountHiW)'(0),
          stream_written[stream_sel][SCOUNT_W-1:REG_DATA_W]
        };
        StreamOriginLo: read_data = stream_origin[stream_sel][TICK_LO_W-1:0];
        default: read_data = stream_origin[stream_sel][TICK_W-1:TICK_LO_W];
      endcase
    end else if (global_index >= GLOBAL_IF_RATE && global_index <= GLOBAL_IF_RATE_LAST) begin
      if (rate_high) read_data = REG_DATA_W'(if_rate_q[rate_sel][IF_RATE_W-1:REG_DATA_W]);
      else read_data = if_rate_q[rate_sel][REG_DATA_W-1:0];
    end else begin
      case (global_index)
        GLOBAL_ID: read_data = IdValue;
        GLOBAL_VERSION: read_data = VersionValue;
        GLOBAL_BUILD:
        read_data = REG_DATA_W'({
          BuildCountW'(RECORD_INPUTS),
          BuildCountW'(LANES),
          BuildChannelW'(E5_CHANNELS),
          BuildChannelW'(L1_CHANNELS)
        });
        GLOBAL_CTRL: read_data = REG_DATA_W'(enable_q);
        GLOBAL_E5_MODE: read_data = REG_DATA_W'(e5_mode_q);
        GLOBAL_CMD_STATUS:
        read_data = REG_DATA_W'({cmd_error, 1'b0, cmd_chan, 1'b0, cmd_op, cmd_outstanding});
        GLOBAL_LATE_COUNT: read_data = late_count;
        GLOBAL_OVERRUN_COUNT: read_data = overrun_count;
        GLOBAL_REFUSED_COUNT: read_data = refused_count;
        GLOBAL_FE_STATUS: read_data = REG_DATA_W'({fe_e5_mode, fe_configured});
        GLOBAL_L1_DROP_COUNT: read_data = l1_drop_count;
        GLOBAL_E5_DROP_COUNT: read_data = e5_drop_count;
        GLOBAL_IRQ_STATUS: read_data = REG_DATA_W'(irq_raw & irq_enable_q);
        GLOBAL_IRQ_ENABLE: read_data = REG_DATA_W'(irq_enable_q);
        GLOBAL_IRQ_RAW: read_data = REG_DATA_W'(irq_raw);
        default: read_data = '0;
      endcase
    end
  end

  // writes
  logic e5_refuse_q;
  logic [N_IRQ-1:0] irq_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      e5_mode_q <= E5_FULL_BAND;
      e5_change_q <= 1'b0;
      e5_refuse_q <= 1'b0;
      error_q <= 1'b0;
      if_rate_q <= '0;
      if_rate_lo_q <= '0;
      irq_enable_q <= '0;
      irq_clear_q <= '0;
      ring_enable_q <= '0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q <= {N_HOST_RINGS{MinSizeLog2}};
      ring_rd_q <= '0;
      ring_cfg_reset_q <= '0;
      ring_rearm_q <= '0;
    end else begin
      e5_change_q <= 1'b0;
      e5_refuse_q <= 1'b0;
      error_q <= 1'b0;
      irq_clear_q <= '0;
      ring_cfg_reset_q <= '0;
      ring_rearm_q <= '0;

      if (write) begin
        if (ring_access) begin
          for (int ring = 0; ring < N_HOST_RINGS; ring++) begin
            if (ring_sel == RingSelW'(ring)) begin
              case (ring_reg)
                RING_REG_BASE_LO, RING_REG_BASE_HI, RING_REG_SIZE: begin
                  if (ring_enable_q[ring] || ring_busy[ring]) begin
                    error_q <= 1'b1;
                  end else begin
                    ring_cfg_reset_q[ring] <= 1'b1;
                    ring_rd_q[ring] <= '0;
                    if (ring_reg == RING_REG_BASE_LO) begin
                      ring_base_lo_q[ring] <= merge_base(ring_base_lo_q[ring], data, write_strobe);
                    end else if (ring_reg == RING_REG_BASE_HI) begin
                      ring_base_hi_q[ring] <=
                              write_strobe[0] ? data[RingBaseHiW-1:0] : ring_base_hi_q[ring];
                    end else if (write_strobe[0]) begin
                      ring_size_q[ring] <= data[RING_SIZE_LOG2_W-1:0] < MinSizeLog2 ?
                              MinSizeLog2 : data[RING_SIZE_LOG2_W-1:0];
                    end
                  end
                end
                RING_REG_RD_INDEX: begin
                  ring_rd_q[ring] <=
                      merge_index(ring_rd_q[ring], data, write_strobe, ring_size_q[ring]);
                end
                RING_REG_CTRL: begin
                  if (write_strobe[0]) begin
                    ring_enable_q[ring] <= data[RingEnableBit];
                    if (data[RingRearmBit] && ring_stopped[ring]) begin
                      if (ring_busy[ring]) error_q <= 1'b1;
                      else ring_rearm_q[ring] <= 1'b1;
                    end
                    if (data[RingRearmBit] && ring_stopped[ring] && ring_busy[ring]) begin
                      ring_enable_q[ring] <= ring_enable_q[ring];
                    end
                  end
                end
                default: begin
                end
              endcase
            end
          end
        end else if (global_index >= GLOBAL_IF_RATE && global_index <= GLOBAL_IF_RATE_LAST) begin
          if (rate_high) begin
            if_rate_q[rate_sel] <= {
              merge_half(if_rate_q[rate_sel][IF_RATE_W-1:REG_DATA_W], data, write_strobe),
              if_rate_lo_q[rate_sel]
            };
          end else begin
            if_rate_lo_q[rate_sel] <= merge_bytes(if_rate_lo_q[rate_sel], data, write_strobe);
          end
        end else begin
          case (global_index)
            GLOBAL_CTRL: if (write_strobe[0]) enable_q <= data[0];
            GLOBAL_E5_MODE: begin
              if (write_strobe[0]) begin
                if (e5_active || snapshot_active) begin
                  e5_refuse_q <= 1'b1;
                end else if (e5_mode_t'(data[0]) != e5_mode_q) begin
                  e5_mode_q   <= e5_mode_t'(data[0]);
                  e5_change_q <= 1'b1;
                end
              end
            end
            GLOBAL_IRQ_STATUS:
            irq_clear_q <= data[N_IRQ-1:0] &
                {{(N_IRQ - BYTE_W) {write_strobe[1]}}, {BYTE_W{write_strobe[0]}}};
            GLOBAL_IRQ_ENABLE: begin
              irq_enable_q <= N_IRQ'(merge_bytes(REG_DATA_W'(irq_enable_q), data, write_strobe));
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  assign write_error = error_q;
  assign e5_refuse = e5_refuse_q;
  assign irq_enable = irq_enable_q;
  assign irq_clear = irq_clear_q;
  assign enable = enable_q;
  assign e5_mode = e5_mode_q;
  assign e5_mode_change = e5_change_q;
  assign if_rate = if_rate_q;

  for (genvar ring = 0; ring < N_HOST_RINGS; ring++) begin : g_ring_cfg
    assign ring_base[ring] = {ring_base_hi_q[ring], ring_base_lo_q[ring], RingBaseAlignW'(0)};
  end

  assign ring_enable = ring_enable_q;
  assign ring_size_log2 = ring_size_q;
  assign ring_rd_index = ring_rd_q;
  assign ring_cfg_reset = ring_cfg_reset_q;
  assign ring_rearm = ring_rearm_q;

endmodule
