module rb_host_regs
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

    // AXI4-Lite slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [ AXI_RESP_W-1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [ AXI_RESP_W-1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // unit partners
    rb_ctl_if.host         ctl,
    rb_chan_status_if.host chan_status,
    rb_mem_wr_if.host      mem_wr,

    // unit register bus
    output logic                       unit_req_valid,
    output reg_unit_t                  unit_sel,
    output logic                       unit_req_write,
    output logic      [REG_ADDR_W-1:0] unit_req_addr,
    output logic      [REG_DATA_W-1:0] unit_req_wdata,
    output logic      [REG_STRB_W-1:0] unit_req_wstrb,
    input  logic                       unit_req_ready,
    input  logic                       unit_resp_valid,
    input  logic                       unit_resp_err,
    input  logic      [REG_DATA_W-1:0] unit_resp_rdata,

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
    input  logic     [        N_IRQ-1:0]                irq_event,
    output logic                                        enable,
    output e5_mode_t                                    e5_mode,
    output logic                                        e5_mode_change,
    output logic     [    N_STREAMS-1:0][IF_RATE_W-1:0] if_rate,
    output logic                                        irq,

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
    input  logic      [N_HOST_RINGS-1:0][   EVENT_COUNT_W-1:0] ring_record_count,
    input  logic      [N_HOST_RINGS-1:0]                       ring_advance,
    input  logic      [N_HOST_RINGS-1:0]                       ring_drop,
    input  logic      [N_HOST_RINGS-1:0]                       ring_error,

    // committed loop settings
    output logic [L1_CHANNELS+E5_CHANNELS-1:0] chan_four_quad
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int unsigned ShadowRowsRaw = 1 << $clog2(4 * Channels);
  localparam int unsigned ShadowRows = ShadowRowsRaw < 64 ? 64 : ShadowRowsRaw;
  localparam int unsigned RowW = $clog2(ShadowRows);
  localparam int unsigned RowWordW = SHADOW_ROW_W;

  // address fields
  localparam int unsigned UnitLsb = $clog2(REG_UNIT_BASE);
  localparam int unsigned UnitW = AXIL_ADDR_W - UnitLsb;
  localparam int unsigned UnitSelW = $bits(reg_unit_t);
  localparam int unsigned ChanOffsetW = 8;
  localparam int unsigned ChanLoopWordW = $clog2(REG_CHAN_LOOP_WORDS);
  localparam int unsigned WindowWordLsb = REG_BYTE_OFFSET_W + WINDOW_WORD_W;
  localparam int unsigned ChanRegionLsb = 15;
  localparam int unsigned CodeRegionLsb = 17;
  localparam int unsigned SlotRegionLsb = 11;
  localparam int unsigned ChanRegionW = AXIL_ADDR_W - ChanRegionLsb;
  localparam int unsigned CodeRegionW = AXIL_ADDR_W - CodeRegionLsb;
  localparam int unsigned SlotRegionW = AXIL_ADDR_W - SlotRegionLsb;
  localparam logic [ChanRegionW-1:0] ChanRegion = ChanRegionW'('h02);
  localparam logic [ChanRegionW-1:0] SecRegion = ChanRegionW'('h08);
  localparam logic [ChanRegionW-1:0] DecCodeRegion = ChanRegionW'('h0A);
  localparam logic [CodeRegionW-1:0] CodeRegion = CodeRegionW'('h1);
  localparam logic [SlotRegionW-1:0] SlotRegion = SlotRegionW'('h090);

  // channel block offsets
  localparam logic [ChanOffsetW-1:0] ChanCommit = ChanOffsetW'('h40);
  localparam logic [ChanOffsetW-1:0] ChanStatus = ChanOffsetW'('h4C);
  localparam logic [ChanOffsetW-1:0] ChanStatusEnd = ChanOffsetW'('h54);
  localparam logic [ChanOffsetW-1:0] ChanStartParam = ChanOffsetW'('h80);
  localparam logic [ChanOffsetW-1:0] ChanStartParamEnd = ChanOffsetW'('hC0);
  localparam int unsigned RowHalfBit = 5;
  localparam int unsigned RowStartBit = 7;
  localparam int unsigned NextChunkBit = 4;

  // commit check latency
  localparam int unsigned CheckCountW = 2;
  localparam logic [CheckCountW-1:0] CheckLast = CheckCountW'(2);

  // start row
  localparam int unsigned StartRowUsedW = CHUNK_W + 2 * RATE_W + $bits(lfsr_states_t);

  typedef struct packed {
    lfsr_states_t lfsr;
    logic [RATE_W-1:0] code_rate;
    logic [RATE_W-1:0] carr_rate;
    logic [CHUNK_W-1:0] chunk;
  } start_row_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_DECODE,
    ST_EXEC,
    ST_GLOBAL_WRITE,
    ST_STATUS_WAIT,
    ST_RAM_READ,
    ST_RAM_CAPTURE,
    ST_RAM_WRITE,
    ST_CMD_WAIT,
    ST_ROWS_READ,
    ST_ROWS_CAPTURE,
    ST_CHECK,
    ST_CTL_SEND,
    ST_MEM_SEND,
    ST_UNIT_SEND,
    ST_UNIT_WAIT,
    ST_RESP
  } state_t;

  typedef enum logic [2:0] {
    KIND_UNMAPPED,
    KIND_GLOBAL,
    KIND_SHADOW,
    KIND_STATUS,
    KIND_COMMAND,
    KIND_WINDOW,
    KIND_UNIT,
    KIND_NONE
  } kind_t;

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

  // address and data holding registers
  state_t state_q;
  logic start_write;
  logic start_read;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic [REG_DATA_W-1:0] w_data_q;
  logic [REG_STRB_W-1:0] w_strb_q;

  rb_host_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .idle          (state_q == ST_IDLE),
      .start_write   (start_write),
      .start_read    (start_read),
      .aw_addr       (aw_addr_q),
      .ar_addr       (ar_addr_q),
      .w_data        (w_data_q),
      .w_strb        (w_strb_q)
  );

  // access under way
  logic acc_write_q;
  logic [AXIL_ADDR_W-1:0] acc_addr_q;
  logic [REG_DATA_W-1:0] acc_data_q;
  logic [REG_STRB_W-1:0] acc_strb_q;
  kind_t kind_q;
  logic [CH_W-1:0] chan_q;
  logic l1_chan_q;
  ctl_op_t op_q;
  mem_target_t target_q;
  logic [WINDOW_ADDR_W-1:0] word_addr_q;
  reg_unit_t unit_sel_q;
  logic [REG_ADDR_W-1:0] unit_addr_q;
  logic unit_valid_q;
  logic [GLOBAL_INDEX_W-1:0] global_index;
  logic [ChanOffsetW-1:0] chan_offset;
  logic [CH_W-1:0] addr_chan;

  assign global_index = acc_addr_q[UnitLsb-1:REG_BYTE_OFFSET_W];
  assign chan_offset  = acc_addr_q[ChanOffsetW-1:0];
  assign addr_chan    = acc_addr_q[ChanOffsetW+:CH_W];

  function automatic logic global_mapped(logic [GLOBAL_INDEX_W-1:0] index);
    logic mapped;
    mapped = 1'b0;
    if (index <= GLOBAL_BUILD || (index >= GLOBAL_CTRL && index <= GLOBAL_CMD_STATUS))
      mapped = 1'b1;
    if (index >= GLOBAL_IF_RATE && index <= GLOBAL_E5_DROP_COUNT) mapped = 1'b1;
    if (index >= GLOBAL_IRQ_STATUS && index <= GLOBAL_IRQ_RAW) mapped = 1'b1;
    if (index >= GLOBAL_STREAM && index <= GLOBAL_STREAM_LAST) mapped = 1'b1;
    if (index >= GLOBAL_RING && index <= GLOBAL_RING_LAST &&
        index[RING_REG_W-1:0] <= RING_REG_RECORD_COUNT)
      mapped = 1'b1;
    return mapped;
  endfunction

  // shadow RAM
  logic [RowWordW-1:0] ram_rdata;
  logic clear_done_q;
  logic [RowWordW-1:0] row_q;
  logic [1:0][RowWordW-1:0] rows_q;
  logic row_index_q;
  logic [1:0] row_base;
  logic [WINDOW_WORD_W-1:0] word_index;
  logic [RowWordW-1:0] merged_row;
  start_row_t start_row;

  assign row_base   = {acc_addr_q[RowStartBit], acc_addr_q[RowHalfBit]};
  assign word_index = acc_addr_q[REG_BYTE_OFFSET_W+:WINDOW_WORD_W];
  assign start_row  = start_row_t'(rows_q[1][StartRowUsedW-1:0]);

  always_comb begin
    merged_row = row_q;
    merged_row[REG_DATA_W*word_index+:REG_DATA_W] =
        merge_bytes(row_q[REG_DATA_W*word_index+:REG_DATA_W], acc_data_q, acc_strb_q);
  end

  rb_host_shadow #(
      .ROWS(ShadowRows)
  ) u_shadow (
      .clk       (clk),
      .rst_n     (rst_n),
      .read      (state_q == ST_RAM_READ),
      .write     (state_q == ST_RAM_WRITE),
      .rows_read (state_q == ST_ROWS_READ),
      .addr      (RowW'({chan_q, row_base})),
      .rows_addr (RowW'({chan_q, op_q == CTL_START, row_index_q})),
      .wdata     (merged_row),
      .rdata     (ram_rdata),
      .clear_done(clear_done_q)
  );

  // commit checks
  cfg_err_t check_error;
  logic [CheckCountW-1:0] check_count_q;

  rb_host_cfg_check u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (chan_cfg_t'(rows_q)),
      .l1_channel(l1_chan_q),
      .error     (check_error)
  );

  // interrupt bits and refusals
  logic [N_IRQ-1:0] irq_raw_q;
  logic [N_IRQ-1:0] irq_enable_q;
  logic [N_IRQ-1:0] irq_clear;
  logic [EVENT_COUNT_W-1:0] refused_count_q;
  logic local_refuse;
  logic e5_refuse;

  // channel commands
  logic cmd_outstanding_q;
  ctl_op_t cmd_op_q;
  logic [CH_W-1:0] cmd_chan_q;
  cfg_err_t cmd_error_q;
  logic ctl_valid_q;
  logic status_req_q;

  // channel status answer
  logic [REG_DATA_W-1:0] chan_status_word;
  logic chan_outstanding;

  // memory window staging
  rb_host_stage u_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (state_q == ST_EXEC && kind_q == KIND_WINDOW),
      .target      (target_q),
      .word_addr   (word_addr_q),
      .word_index  (word_index),
      .data        (acc_data_q),
      .write_strobe(acc_strb_q),
      .mem_wr      (mem_wr)
  );

  // response
  logic [AXI_RESP_W-1:0] resp_code_q;
  logic [REG_DATA_W-1:0] resp_data_q;

  // the state register is reset, so the responses need no gating with rst_n, which would put the
  // reset tree on an output path
  assign s_axil_bvalid = state_q == ST_RESP && acc_write_q;
  assign s_axil_bresp  = resp_code_q;
  assign s_axil_rvalid = state_q == ST_RESP && !acc_write_q;
  assign s_axil_rresp  = resp_code_q;
  assign s_axil_rdata  = resp_data_q;

  // global and ring registers
  logic [REG_DATA_W-1:0] global_rdata;
  logic global_error;

  rb_host_global #(
      .L1_CHANNELS  (L1_CHANNELS),
      .E5_CHANNELS  (E5_CHANNELS),
      .LANES        (LANES),
      .RECORD_INPUTS(RECORD_INPUTS),
      .INDEX_W      (INDEX_W)
  ) u_global (
      .clk              (clk),
      .rst_n            (rst_n),
      .global_index     (global_index),
      .write            (state_q == ST_EXEC && kind_q == KIND_GLOBAL && acc_write_q),
      .data             (acc_data_q),
      .write_strobe     (acc_strb_q),
      .read_data        (global_rdata),
      .write_error      (global_error),
      .e5_refuse        (e5_refuse),
      .cmd_outstanding  (cmd_outstanding_q),
      .cmd_op           (cmd_op_q),
      .cmd_chan         (cmd_chan_q),
      .cmd_error        (cmd_error_q),
      .refused_count    (refused_count_q),
      .irq_raw          (irq_raw_q),
      .irq_enable       (irq_enable_q),
      .irq_clear        (irq_clear),
      .e5_active        (e5_active),
      .snapshot_active  (snapshot_active),
      .late_count       (late_count),
      .overrun_count    (overrun_count),
      .fe_configured    (fe_configured),
      .fe_e5_mode       (fe_e5_mode),
      .l1_drop_count    (l1_drop_count),
      .e5_drop_count    (e5_drop_count),
      .stream_written   (stream_written),
      .stream_origin    (stream_origin),
      .stream_running   (stream_running),
      .enable           (enable),
      .e5_mode          (e5_mode),
      .e5_mode_change   (e5_mode_change),
      .if_rate          (if_rate),
      .ring_enable      (ring_enable),
      .ring_base        (ring_base),
      .ring_size_log2   (ring_size_log2),
      .ring_rd_index    (ring_rd_index),
      .ring_cfg_reset   (ring_cfg_reset),
      .ring_rearm       (ring_rearm),
      .ring_wr_index    (ring_wr_index),
      .ring_stopped     (ring_stopped),
      .ring_stop_resp   (ring_stop_resp),
      .ring_busy        (ring_busy),
      .ring_drop_count  (ring_drop_count),
      .ring_record_count(ring_record_count)
  );

  // access sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      acc_write_q <= 1'b0;
      acc_addr_q <= '0;
      acc_data_q <= '0;
      acc_strb_q <= '0;
      kind_q <= KIND_UNMAPPED;
      chan_q <= '0;
      l1_chan_q <= 1'b0;
      op_q <= CTL_COMMIT;
      target_q <= MEM_CODE_RAM;
      word_addr_q <= '0;
      unit_sel_q <= REG_UNIT_INTAKE;
      unit_addr_q <= '0;
      unit_valid_q <= 1'b0;
      row_q <= '0;
      rows_q <= '0;
      row_index_q <= 1'b0;
      check_count_q <= '0;
      resp_code_q <= AXI_OKAY;
      resp_data_q <= '0;
      local_refuse <= 1'b0;
      ctl_valid_q <= 1'b0;
      status_req_q <= 1'b0;
    end else begin
      local_refuse <= 1'b0;
      status_req_q <= 1'b0;

      case (state_q)
        ST_IDLE: begin
          if (start_write) begin
            acc_write_q <= 1'b1;
            acc_addr_q <= aw_addr_q;
            acc_data_q <= w_data_q;
            acc_strb_q <= w_strb_q;
            state_q <= ST_DECODE;
          end else if (start_read) begin
            acc_write_q <= 1'b0;
            acc_addr_q <= ar_addr_q;
            acc_data_q <= '0;
            acc_strb_q <= '0;
            state_q <= ST_DECODE;
          end
        end

        ST_DECODE: begin
          kind_q <= KIND_UNMAPPED;
          chan_q <= addr_chan;
          l1_chan_q <= addr_chan < CH_W'(L1_CHANNELS);
          op_q <= CTL_COMMIT;
          target_q <= MEM_CODE_RAM;
          word_addr_q <= acc_addr_q[WindowWordLsb+:WINDOW_ADDR_W];
          unit_sel_q <= reg_unit_t'(acc_addr_q[UnitLsb+:UnitSelW] - UnitSelW'(1));
          unit_addr_q <= REG_ADDR_W'(global_index);
          if (acc_addr_q[AXIL_ADDR_W-1:UnitLsb] == '0) begin
            if (global_mapped(global_index)) kind_q <= KIND_GLOBAL;
          end else if (acc_addr_q[AXIL_ADDR_W-1:UnitLsb] <= UnitW'(N_REG_UNITS)) begin
            kind_q <= KIND_UNIT;
          end else if (acc_addr_q[AXIL_ADDR_W-1:ChanRegionLsb] == ChanRegion) begin
            if (addr_chan < CH_W'(Channels)) begin
              if (chan_offset < ChanCommit ||
                  (chan_offset >= ChanStartParam && chan_offset < ChanStartParamEnd)) begin
                kind_q <= KIND_SHADOW;
              end else if (chan_offset < ChanStatus) begin
                kind_q <= acc_write_q ? KIND_COMMAND : KIND_NONE;
                op_q   <= ctl_op_t'(chan_offset[REG_BYTE_OFFSET_W+:$bits(ctl_op_t)]);
              end else if (chan_offset < ChanStatusEnd) begin
                kind_q <= acc_write_q ? KIND_NONE : KIND_STATUS;
              end else if (chan_offset >= ChanOffsetW'(REG_CHAN_LOOP_OFFSET)) begin
                kind_q <= KIND_UNIT;
                unit_sel_q <= REG_UNIT_LOOP;
                unit_addr_q <= REG_ADDR_W'(REG_CHAN_FLAG) |
                    REG_ADDR_W'({addr_chan, chan_offset[REG_BYTE_OFFSET_W+:ChanLoopWordW]});
              end
            end
          end else if (acc_addr_q[AXIL_ADDR_W-1:CodeRegionLsb] == CodeRegion) begin
            kind_q <= acc_write_q ? KIND_WINDOW : KIND_NONE;
          end else if (acc_addr_q[AXIL_ADDR_W-1:ChanRegionLsb] == SecRegion) begin
            if (addr_chan < CH_W'(Channels)) begin
              kind_q <= acc_write_q ? KIND_WINDOW : KIND_NONE;
            end
            target_q <= MEM_SECONDARY;
            word_addr_q <= WINDOW_ADDR_W'(acc_addr_q[ChanRegionLsb-1:WindowWordLsb]);
          end else if (acc_addr_q[AXIL_ADDR_W-1:SlotRegionLsb] == SlotRegion) begin
            kind_q <= acc_write_q ? KIND_WINDOW : KIND_NONE;
            target_q <= MEM_SLOT;
            word_addr_q <= WINDOW_ADDR_W'(acc_addr_q[SlotRegionLsb-1:WindowWordLsb]);
          end else if (acc_addr_q[AXIL_ADDR_W-1:ChanRegionLsb] == DecCodeRegion) begin
            kind_q <= KIND_UNIT;
            unit_sel_q <= REG_UNIT_DEC;
            unit_addr_q <= REG_ADDR_W'(REG_DEC_CODE_FLAG) |
                REG_ADDR_W'(acc_addr_q[ChanRegionLsb-1:REG_BYTE_OFFSET_W]);
          end
          state_q <= ST_EXEC;
        end

        ST_EXEC: begin
          resp_code_q <= AXI_OKAY;
          resp_data_q <= '0;
          state_q <= ST_RESP;
          case (kind_q)
            KIND_UNMAPPED: begin
              resp_code_q <= AXI_SLVERR;
            end

            KIND_GLOBAL: begin
              if (acc_write_q) state_q <= ST_GLOBAL_WRITE;
              else resp_data_q <= global_rdata;
            end

            KIND_SHADOW: begin
              if (acc_write_q && !row_base[1]) begin
                status_req_q <= 1'b1;
                state_q <= ST_STATUS_WAIT;
              end else begin
                state_q <= ST_RAM_READ;
              end
            end

            KIND_STATUS: begin
              status_req_q <= 1'b1;
              state_q <= ST_STATUS_WAIT;
            end

            KIND_COMMAND: begin
              row_index_q <= 1'b0;
              state_q <= ST_CMD_WAIT;
            end

            KIND_UNIT: begin
              unit_valid_q <= 1'b1;
              state_q <= ST_UNIT_SEND;
            end

            KIND_WINDOW: begin
              if (word_index == WINDOW_WORD_W'(WINDOW_WORDS - 1)) state_q <= ST_MEM_SEND;
            end

            default: begin
            end
          endcase
        end

        ST_GLOBAL_WRITE: begin
          resp_code_q <= global_error ? AXI_SLVERR : AXI_OKAY;
          state_q <= ST_RESP;
        end

        ST_STATUS_WAIT: begin
          if (chan_status.resp_valid) begin
            if (kind_q == KIND_SHADOW) begin
              if (chan_status.commit_pending || (chan_outstanding && cmd_op_q == CTL_COMMIT)) begin
                resp_code_q <= AXI_SLVERR;
                resp_data_q <= '0;
                state_q <= ST_RESP;
              end else begin
                state_q <= ST_RAM_READ;
              end
            end else begin
              resp_code_q <= AXI_OKAY;
              resp_data_q <= chan_status_word;
              state_q <= ST_RESP;
            end
          end
        end

        ST_RAM_READ: begin
          if (clear_done_q) state_q <= ST_RAM_CAPTURE;
        end

        ST_RAM_CAPTURE: begin
          row_q <= ram_rdata;
          if (acc_write_q) begin
            state_q <= ST_RAM_WRITE;
          end else begin
            resp_code_q <= AXI_OKAY;
            resp_data_q <= ram_rdata[REG_DATA_W*word_index+:REG_DATA_W];
            state_q <= ST_RESP;
          end
        end

        ST_RAM_WRITE: begin
          resp_code_q <= AXI_OKAY;
          resp_data_q <= '0;
          state_q <= ST_RESP;
        end

        ST_CMD_WAIT: begin
          if (clear_done_q && !cmd_outstanding_q) begin
            if (op_q == CTL_STOP) begin
              ctl_valid_q <= 1'b1;
              state_q <= ST_CTL_SEND;
            end else begin
              state_q <= ST_ROWS_READ;
            end
          end
        end

        ST_ROWS_READ: begin
          state_q <= ST_ROWS_CAPTURE;
        end

        ST_ROWS_CAPTURE: begin
          rows_q[row_index_q] <= ram_rdata;
          row_index_q <= 1'b1;
          check_count_q <= '0;
          if (!row_index_q) begin
            state_q <= ST_ROWS_READ;
          end else if (op_q == CTL_COMMIT) begin
            state_q <= ST_CHECK;
          end else begin
            ctl_valid_q <= 1'b1;
            state_q <= ST_CTL_SEND;
          end
        end

        ST_CHECK: begin
          check_count_q <= check_count_q + CheckCountW'(1);
          if (check_count_q == CheckLast) begin
            if (check_error != CFG_OK) begin
              local_refuse <= 1'b1;
              resp_code_q <= AXI_OKAY;
              resp_data_q <= '0;
              state_q <= ST_RESP;
            end else begin
              ctl_valid_q <= 1'b1;
              state_q <= ST_CTL_SEND;
            end
          end
        end

        ST_CTL_SEND: begin
          if (ctl.req_ready) begin
            ctl_valid_q <= 1'b0;
            resp_code_q <= AXI_OKAY;
            resp_data_q <= '0;
            state_q <= ST_RESP;
          end
        end

        ST_MEM_SEND: begin
          if (mem_wr.ready) begin
            resp_code_q <= AXI_OKAY;
            resp_data_q <= '0;
            state_q <= ST_RESP;
          end
        end

        ST_UNIT_SEND: begin
          if (unit_req_ready) begin
            unit_valid_q <= 1'b0;
            state_q <= ST_UNIT_WAIT;
          end
        end

        ST_UNIT_WAIT: begin
          if (unit_resp_valid) begin
            resp_code_q <= unit_resp_err ? AXI_SLVERR : AXI_OKAY;
            resp_data_q <= unit_resp_err || acc_write_q ? '0 : unit_resp_rdata;
            state_q <= ST_RESP;
          end
        end

        ST_RESP: begin
          if (acc_write_q ? s_axil_bready : s_axil_rready) state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // command bookkeeping
  chan_cfg_t commit_cfg;

  rb_host_cmd #(
      .CHANNELS(Channels)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_taken(ctl_valid_q && ctl.req_ready),
      .ctl_op(op_q),
      .ctl_ch(chan_q),
      .ctl_four_quad(commit_cfg.loop.pll_type == PLL_FOUR_QUAD),
      .answer_valid(ctl.resp_valid),
      .answer_err(ctl.resp_err),
      .e5_refuse(e5_refuse),
      .commit_refuse(local_refuse),
      .commit_error(check_error),
      .chan(chan_q),
      .chan_outstanding(chan_outstanding),
      .status_flags({
        chan_status.gen,
        chan_status.start_pending,
        chan_status.commit_pending,
        chan_status.update_pending,
        chan_status.busy,
        chan_status.active
      }),
      .next_chunk(chan_status.next_chunk),
      .next_chunk_read(acc_addr_q[NextChunkBit]),
      .status_word(chan_status_word),
      .irq_event(irq_event),
      .ring_advance(ring_advance),
      .ring_drop(ring_drop),
      .ring_error(ring_error),
      .irq_clear(irq_clear),
      .irq_enable(irq_enable_q),
      .cmd_outstanding(cmd_outstanding_q),
      .cmd_op(cmd_op_q),
      .cmd_chan(cmd_chan_q),
      .cmd_error(cmd_error_q),
      .refused_count(refused_count_q),
      .irq_raw(irq_raw_q),
      .irq(irq),
      .chan_four_quad(chan_four_quad)
  );

  // partner ports
  assign commit_cfg = chan_cfg_t'(rows_q);
  assign ctl.req_valid = ctl_valid_q;
  assign ctl.req_op = op_q;
  assign ctl.req_ch = chan_q;
  assign ctl.req_cfg = commit_cfg;

  always_comb begin
    ctl.req_start = '0;
    ctl.req_start.ch = chan_q;
    ctl.req_start.nco = nco_state_t'(rows_q[0]);
    ctl.req_start.chunk = start_row.chunk;
    ctl.req_start.carr_rate = start_row.carr_rate;
    ctl.req_start.code_rate = start_row.code_rate;
    ctl.req_start.lfsr = start_row.lfsr;
  end

  assign chan_status.req_valid = status_req_q;
  assign chan_status.req_ch = chan_q;

  assign unit_req_valid = unit_valid_q;
  assign unit_sel = unit_sel_q;
  assign unit_req_write = acc_write_q;
  assign unit_req_addr = unit_addr_q;
  assign unit_req_wdata = acc_data_q;
  assign unit_req_wstrb = acc_strb_q;


endmodule
