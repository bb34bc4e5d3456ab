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
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // unit partners
    rb_ctl_if.host         ctl,
    rb_chan_status_if.host chan_status,
    rb_mem_wr_if.host      mem_wr,

    // unit register bus, one access at a time to the selected unit
    output logic                       unit_req_valid,
    output reg_unit_t                  unit_sel,
    output logic                       unit_req_write,
    output logic      [REG_ADDR_W-1:0] unit_req_addr,
    output logic      [          31:0] unit_req_wdata,
    output logic      [           3:0] unit_req_wstrb,
    input  logic                       unit_req_ready,
    input  logic                       unit_resp_valid,
    input  logic                       unit_resp_err,
    input  logic      [          31:0] unit_resp_rdata,

    // global inputs and outputs
    input  logic                                    e5_active,
    input  logic                                    snapshot_active,
    input  logic     [         31:0]                late_count,
    input  logic     [         31:0]                overrun_count,
    input  logic                                    fe_configured,
    input  e5_mode_t                                fe_e5_mode,
    input  logic     [         31:0]                l1_drop_count,
    input  logic     [         31:0]                e5_drop_count,
    input  logic     [N_STREAMS-1:0][ SCOUNT_W-1:0] stream_written,
    input  logic     [N_STREAMS-1:0][   TICK_W-1:0] stream_origin,
    input  logic     [N_STREAMS-1:0]                stream_running,
    input  logic     [    N_IRQ-1:0]                irq_event,
    output logic                                    enable,
    output e5_mode_t                                e5_mode,
    output logic                                    e5_mode_change,
    output logic     [N_STREAMS-1:0][IF_RATE_W-1:0] if_rate,
    output logic                                    irq,

    // host ring configuration and status
    output logic      [N_HOST_RINGS-1:0]                 ring_enable,
    output logic      [N_HOST_RINGS-1:0][AXI_ADDR_W-1:0] ring_base,
    output logic      [N_HOST_RINGS-1:0][           4:0] ring_size_log2,
    output logic      [N_HOST_RINGS-1:0][   INDEX_W-1:0] ring_rd_index,
    output logic      [N_HOST_RINGS-1:0]                 ring_cfg_reset,
    output logic      [N_HOST_RINGS-1:0]                 ring_rearm,
    input  logic      [N_HOST_RINGS-1:0][   INDEX_W-1:0] ring_wr_index,
    input  logic      [N_HOST_RINGS-1:0]                 ring_stopped,
    input  axi_resp_t [N_HOST_RINGS-1:0]                 ring_stop_resp,
    input  logic      [N_HOST_RINGS-1:0]                 ring_busy,
    input  logic      [N_HOST_RINGS-1:0][          31:0] ring_drop_count,
    input  logic      [N_HOST_RINGS-1:0][          31:0] ring_record_count,
    input  logic      [N_HOST_RINGS-1:0]                 ring_advance,
    input  logic      [N_HOST_RINGS-1:0]                 ring_drop,
    input  logic      [N_HOST_RINGS-1:0]                 ring_error
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int unsigned ShadowRowsRaw = 1 << $clog2(4 * Channels);
  localparam int unsigned ShadowRows = ShadowRowsRaw < 64 ? 64 : ShadowRowsRaw;
  localparam int unsigned RowW = $clog2(ShadowRows);
  localparam int unsigned RowWordW = 256;
  localparam logic [31:0] IdValue = 32'h5242_4753;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [4:0] MinSizeLog2 = 5'd12;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DECODE,
    ST_EXEC,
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

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // each merged word is wider than the field that it updates
  function automatic logic [19:0] merge_base(logic [19:0] old_value, logic [31:0] new_value,
                                             logic [3:0] strobe);
    logic [31:0] merged;
    merged = merge_bytes({old_value, 12'h000}, new_value, strobe);
    return merged[31:12];
  endfunction

  function automatic logic [15:0] merge_half(logic [15:0] old_value, logic [31:0] new_value,
                                             logic [3:0] strobe);
    logic [31:0] merged;
    merged = merge_bytes({16'h0, old_value}, new_value, strobe);
    return merged[15:0];
  endfunction

  function automatic logic [INDEX_W-1:0] merge_index(logic [INDEX_W-1:0] old_value,
                                                     logic [31:0] new_value, logic [3:0] strobe,
                                                     logic [4:0] size_log2);
    logic [31:0] merged;
    merged = merge_bytes({old_value, 4'h0}, new_value, strobe);
    return merged[31:4] & ~({INDEX_W{1'b1}} << (size_log2 - 5'd4));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // address and data holding registers
  state_t state_q;
  logic start_write;
  logic start_read;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;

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
  logic [31:0] acc_data_q;
  logic [3:0] acc_strb_q;
  kind_t kind_q;
  logic [CH_W-1:0] chan_q;
  logic l1_chan_q;
  ctl_op_t op_q;
  mem_target_t target_q;
  logic [11:0] word_addr_q;
  reg_unit_t unit_sel_q;
  logic [REG_ADDR_W-1:0] unit_addr_q;
  logic unit_valid_q;
  logic [9:0] global_index;
  logic [7:0] chan_offset;

  assign global_index = acc_addr_q[11:2];
  assign chan_offset  = acc_addr_q[7:0];

  function automatic logic global_mapped(logic [9:0] index);
    logic mapped;
    mapped = 1'b0;
    if (index <= 10'd2 || (index >= 10'd4 && index <= 10'd6)) mapped = 1'b1;
    if (index >= 10'd8 && index <= 10'd21) mapped = 1'b1;
    if (index >= 10'd32 && index <= 10'd34) mapped = 1'b1;
    if (index >= 10'd48 && index <= 10'd63) mapped = 1'b1;
    if (index >= 10'd64 && index <= 10'd127 && index[3:0] <= 4'd8) mapped = 1'b1;
    return mapped;
  endfunction

  // shadow RAM and its clear after reset
  logic ram_en;
  logic ram_we;
  logic [RowW-1:0] ram_addr;
  logic [RowWordW-1:0] ram_wdata;
  logic [RowWordW-1:0] ram_rdata;
  logic clear_done_q;
  logic [RowW-1:0] clear_row_q;
  logic [RowWordW-1:0] row_q;
  logic [1:0][RowWordW-1:0] rows_q;
  logic row_index_q;
  logic [1:0] row_base;
  logic [2:0] word_index;
  logic [RowWordW-1:0] merged_row;

  assign row_base   = {acc_addr_q[7], acc_addr_q[5]};
  assign word_index = acc_addr_q[4:2];

  always_comb begin
    merged_row = row_q;
    merged_row[32*word_index+:32] = merge_bytes(row_q[32*word_index+:32], acc_data_q, acc_strb_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_done_q <= 1'b0;
      clear_row_q  <= '0;
    end else if (!clear_done_q) begin
      clear_row_q <= clear_row_q + RowW'(1);
      if (clear_row_q == RowW'(ShadowRows - 1)) clear_done_q <= 1'b1;
    end
  end

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = RowW'({chan_q, row_base});
    ram_wdata = merged_row;
    if (!clear_done_q) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = clear_row_q;
      ram_wdata = '0;
    end else if (state_q == ST_RAM_READ) begin
      ram_en = 1'b1;
    end else if (state_q == ST_RAM_WRITE) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end else if (state_q == ST_ROWS_READ) begin
      ram_en   = 1'b1;
      ram_addr = RowW'({chan_q, op_q == CTL_START, row_index_q});
    end
  end

  rb_ram_sp #(
      .DEPTH(ShadowRows),
      .WIDTH(RowWordW)
  ) u_shadow (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // commit checks
  cfg_err_t check_error;
  logic [1:0] check_count_q;

  rb_host_cfg_check u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (chan_cfg_t'(rows_q)),
      .l1_channel(l1_chan_q),
      .error     (check_error)
  );

  // global registers
  logic enable_q;
  e5_mode_t e5_mode_q;
  logic e5_change_q;
  logic [N_STREAMS-1:0][IF_RATE_W-1:0] if_rate_q;
  logic [N_STREAMS-1:0][31:0] if_rate_lo_q;
  logic [N_IRQ-1:0] irq_raw_q;
  logic [N_IRQ-1:0] irq_enable_q;
  logic [N_IRQ-1:0] irq_clear;
  logic [31:0] refused_count_q;
  logic local_refuse;
  logic [N_HOST_RINGS-1:0] ring_enable_q;
  logic [N_HOST_RINGS-1:0][19:0] ring_base_lo_q;
  logic [N_HOST_RINGS-1:0][7:0] ring_base_hi_q;
  logic [N_HOST_RINGS-1:0][4:0] ring_size_q;
  logic [N_HOST_RINGS-1:0][INDEX_W-1:0] ring_rd_q;
  logic [N_HOST_RINGS-1:0] ring_cfg_reset_q;
  logic [N_HOST_RINGS-1:0] ring_rearm_q;

  // channel commands
  logic cmd_outstanding_q;
  ctl_op_t cmd_op_q;
  logic [CH_W-1:0] cmd_chan_q;
  cfg_err_t cmd_error_q;
  logic ctl_valid_q;
  logic status_req_q;

  // channel status answer
  logic [31:0] chan_status_word;
  logic chan_outstanding;
  cfg_err_t chan_error;

  // staging register
  logic [7:0][31:0] stage_q;
  mem_target_t stage_target_q;
  logic [11:0] stage_addr_q;
  logic mem_valid_q;

  // response
  logic [1:0] resp_code_q;
  logic [31:0] resp_data_q;

  // the state register is reset, so the responses need no gating with rst_n, which would put the
  // reset tree on an output path
  assign s_axil_bvalid = state_q == ST_RESP && acc_write_q;
  assign s_axil_bresp  = resp_code_q;
  assign s_axil_rvalid = state_q == ST_RESP && !acc_write_q;
  assign s_axil_rresp  = resp_code_q;
  assign s_axil_rdata  = resp_data_q;

  // global read data
  logic [31:0] global_rdata;
  logic [ 1:0] ring_sel;
  logic [ 3:0] ring_reg;

  assign ring_sel = global_index[5:4];
  assign ring_reg = global_index[3:0];

  always_comb begin
    global_rdata = '0;
    if (global_index >= 10'd64) begin
      case (ring_reg)
        4'd0: global_rdata = {ring_base_lo_q[ring_sel], 12'h000};
        4'd1: global_rdata = {24'h0, ring_base_hi_q[ring_sel]};
        4'd2: global_rdata = {27'h0, ring_size_q[ring_sel]};
        4'd3: global_rdata = {ring_wr_index[ring_sel], 4'h0};
        4'd4: global_rdata = {ring_rd_q[ring_sel], 4'h0};
        4'd5: global_rdata = {31'h0, ring_enable_q[ring_sel]};
        4'd6:
        global_rdata = {
          28'h0, ring_busy[ring_sel], ring_stop_resp[ring_sel], ring_stopped[ring_sel]
        };
        4'd7: global_rdata = ring_drop_count[ring_sel];
        4'd8: global_rdata = ring_record_count[ring_sel];
        default: global_rdata = '0;
      endcase
    end else if (global_index >= 10'd48 && global_index <= 10'd63) begin
      case (global_index[1:0])
        2'd0: global_rdata = stream_written[global_index[3:2]][31:0];
        2'd1:
        global_rdata = {
          stream_running[global_index[3:2]], 21'h0, stream_written[global_index[3:2]][SCOUNT_W-1:32]
        };
        2'd2: global_rdata = stream_origin[global_index[3:2]][31:0];
        default: global_rdata = stream_origin[global_index[3:2]][TICK_W-1:32];
      endcase
    end else if (global_index >= 10'd8 && global_index <= 10'd15) begin
      if (global_index[0]) global_rdata = {16'h0, if_rate_q[global_index[2:1]][47:32]};
      else global_rdata = if_rate_q[global_index[2:1]][31:0];
    end else begin
      case (global_index)
        10'd0: global_rdata = IdValue;
        10'd1: global_rdata = VersionValue;
        10'd2:
        global_rdata = {8'h0, 4'(RECORD_INPUTS), 4'(LANES), 8'(E5_CHANNELS), 8'(L1_CHANNELS)};
        10'd4: global_rdata = {31'h0, enable_q};
        10'd5: global_rdata = {31'h0, e5_mode_q};
        10'd6:
        global_rdata = {16'h0, cmd_error_q, 1'b0, cmd_chan_q, 1'b0, cmd_op_q, cmd_outstanding_q};
        10'd16: global_rdata = late_count;
        10'd17: global_rdata = overrun_count;
        10'd18: global_rdata = refused_count_q;
        10'd19: global_rdata = {30'h0, fe_e5_mode, fe_configured};
        10'd20: global_rdata = l1_drop_count;
        10'd21: global_rdata = e5_drop_count;
        10'd32: global_rdata = 32'(irq_raw_q & irq_enable_q);
        10'd33: global_rdata = 32'(irq_enable_q);
        10'd34: global_rdata = 32'(irq_raw_q);
        default: global_rdata = '0;
      endcase
    end
  end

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
      enable_q <= 1'b0;
      e5_mode_q <= E5_FULL_BAND;
      e5_change_q <= 1'b0;
      if_rate_q <= '0;
      if_rate_lo_q <= '0;
      irq_enable_q <= '0;
      irq_clear <= '0;
      ring_enable_q <= '0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q <= {N_HOST_RINGS{MinSizeLog2}};
      ring_rd_q <= '0;
      ring_cfg_reset_q <= '0;
      ring_rearm_q <= '0;
      local_refuse <= 1'b0;
      ctl_valid_q <= 1'b0;
      status_req_q <= 1'b0;
      stage_q <= '0;
      stage_target_q <= MEM_CODE_RAM;
      stage_addr_q <= '0;
      mem_valid_q <= 1'b0;
    end else begin
      e5_change_q <= 1'b0;
      irq_clear <= '0;
      ring_cfg_reset_q <= '0;
      ring_rearm_q <= '0;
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
          chan_q <= acc_addr_q[14:8];
          l1_chan_q <= acc_addr_q[14:8] < CH_W'(L1_CHANNELS);
          op_q <= CTL_COMMIT;
          target_q <= MEM_CODE_RAM;
          word_addr_q <= acc_addr_q[16:5];
          unit_sel_q <= reg_unit_t'(acc_addr_q[14:12] - 3'd1);
          unit_addr_q <= REG_ADDR_W'(acc_addr_q[11:2]);
          if (acc_addr_q[19:12] == 8'h00) begin
            if (global_mapped(global_index)) kind_q <= KIND_GLOBAL;
          end else if (acc_addr_q[19:12] <= 8'(N_REG_UNITS)) begin
            kind_q <= KIND_UNIT;
          end else if (acc_addr_q[19:15] == 5'b00010) begin
            if (acc_addr_q[14:8] < CH_W'(Channels)) begin
              if (chan_offset < 8'h40 || (chan_offset >= 8'h80 && chan_offset < 8'hC0)) begin
                kind_q <= KIND_SHADOW;
              end else if (chan_offset < 8'h4C) begin
                kind_q <= acc_write_q ? KIND_COMMAND : KIND_NONE;
                op_q   <= ctl_op_t'(chan_offset[3:2]);
              end else if (chan_offset < 8'h54) begin
                kind_q <= acc_write_q ? KIND_NONE : KIND_STATUS;
              end else if (chan_offset >= 8'(REG_CHAN_LOOP_OFFSET)) begin
                kind_q <= KIND_UNIT;
                unit_sel_q <= REG_UNIT_LOOP;
                unit_addr_q <= REG_ADDR_W'(REG_CHAN_FLAG) | REG_ADDR_W'({acc_addr_q[14:8], chan_offset[5:2]});
              end
            end
          end else if (acc_addr_q[19:17] == 3'b001) begin
            kind_q <= acc_write_q ? KIND_WINDOW : KIND_NONE;
          end else if (acc_addr_q[19:15] == 5'b01000) begin
            if (acc_addr_q[14:8] < CH_W'(Channels)) begin
              kind_q <= acc_write_q ? KIND_WINDOW : KIND_NONE;
            end
            target_q <= MEM_SECONDARY;
            word_addr_q <= {2'b00, acc_addr_q[14:5]};
          end else if (acc_addr_q[19:11] == 9'b0_1001_0000) begin
            kind_q <= acc_write_q ? KIND_WINDOW : KIND_NONE;
            target_q <= MEM_SLOT;
            word_addr_q <= {6'b0, acc_addr_q[10:5]};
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
              if (!acc_write_q) begin
                resp_data_q <= global_rdata;
              end else if (global_index >= 10'd64) begin
                case (ring_reg)
                  4'd0, 4'd1, 4'd2: begin
                    if (ring_enable_q[ring_sel] || ring_busy[ring_sel]) begin
                      resp_code_q <= AXI_SLVERR;
                    end else begin
                      ring_cfg_reset_q[ring_sel] <= 1'b1;
                      ring_rd_q[ring_sel] <= '0;
                      if (ring_reg == 4'd0) begin
                        ring_base_lo_q[ring_sel] <=
                            merge_base(ring_base_lo_q[ring_sel], acc_data_q, acc_strb_q);
                      end else if (ring_reg == 4'd1) begin
                        ring_base_hi_q[ring_sel] <= acc_strb_q[0] ?
                            acc_data_q[7:0] : ring_base_hi_q[ring_sel];
                      end else if (acc_strb_q[0]) begin
                        ring_size_q[ring_sel] <= acc_data_q[4:0] < MinSizeLog2 ?
                            MinSizeLog2 : acc_data_q[4:0];
                      end
                    end
                  end
                  4'd4: begin
                    ring_rd_q[ring_sel] <= merge_index(ring_rd_q[ring_sel], acc_data_q, acc_strb_q,
                                                       ring_size_q[ring_sel]);
                  end
                  4'd5: begin
                    if (acc_strb_q[0]) begin
                      ring_enable_q[ring_sel] <= acc_data_q[0];
                      if (acc_data_q[1] && ring_stopped[ring_sel]) begin
                        if (ring_busy[ring_sel]) resp_code_q <= AXI_SLVERR;
                        else ring_rearm_q[ring_sel] <= 1'b1;
                      end
                      if (acc_data_q[1] && ring_stopped[ring_sel] && ring_busy[ring_sel]) begin
                        ring_enable_q[ring_sel] <= ring_enable_q[ring_sel];
                      end
                    end
                  end
                  default: begin
                  end
                endcase
              end else if (global_index >= 10'd8 && global_index <= 10'd15) begin
                if (global_index[0]) begin
                  if_rate_q[global_index[2:1]] <= {
                    merge_half(if_rate_q[global_index[2:1]][47:32], acc_data_q, acc_strb_q),
                    if_rate_lo_q[global_index[2:1]]
                  };
                end else begin
                  if_rate_lo_q[global_index[2:1]] <=
                      merge_bytes(if_rate_lo_q[global_index[2:1]], acc_data_q, acc_strb_q);
                end
              end else begin
                case (global_index)
                  10'd4: if (acc_strb_q[0]) enable_q <= acc_data_q[0];
                  10'd5: begin
                    if (acc_strb_q[0]) begin
                      if (e5_active || snapshot_active) begin
                        local_refuse <= 1'b1;
                      end else if (e5_mode_t'(acc_data_q[0]) != e5_mode_q) begin
                        e5_mode_q   <= e5_mode_t'(acc_data_q[0]);
                        e5_change_q <= 1'b1;
                      end
                    end
                  end
                  10'd32:
                  irq_clear <= acc_data_q[N_IRQ-1:0] & {
                    {(N_IRQ - 8) {acc_strb_q[1]}}, {8{acc_strb_q[0]}}
                  };
                  10'd33: begin
                    irq_enable_q <= N_IRQ'(merge_bytes(32'(irq_enable_q), acc_data_q, acc_strb_q));
                  end
                  default: begin
                  end
                endcase
              end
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
              if (stage_target_q != target_q || stage_addr_q != word_addr_q) begin
                stage_q <= '0;
                stage_q[word_index] <= merge_bytes(32'h0, acc_data_q, acc_strb_q);
              end else begin
                stage_q[word_index] <= merge_bytes(stage_q[word_index], acc_data_q, acc_strb_q);
              end
              stage_target_q <= target_q;
              stage_addr_q   <= word_addr_q;
              if (word_index == 3'd7) begin
                mem_valid_q <= 1'b1;
                state_q <= ST_MEM_SEND;
              end
            end

            default: begin
            end
          endcase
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
            resp_data_q <= ram_rdata[32*word_index+:32];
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
          check_count_q <= check_count_q + 2'd1;
          if (check_count_q == 2'd2) begin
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
            mem_valid_q <= 1'b0;
            stage_q <= '0;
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

  // command bookkeeping, refusal count and interrupts
  rb_host_cmd #(
      .CHANNELS(Channels)
  ) u_cmd (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_taken       (ctl_valid_q && ctl.req_ready),
      .ctl_op          (op_q),
      .ctl_ch          (chan_q),
      .answer_valid    (ctl.resp_valid),
      .answer_err      (ctl.resp_err),
      .e5_refuse       (local_refuse && kind_q == KIND_GLOBAL),
      .commit_refuse   (local_refuse && kind_q == KIND_COMMAND),
      .commit_error    (check_error),
      .chan            (chan_q),
      .chan_error      (chan_error),
      .chan_outstanding(chan_outstanding),
      .irq_event       (irq_event),
      .ring_advance    (ring_advance),
      .ring_drop       (ring_drop),
      .ring_error      (ring_error),
      .irq_clear       (irq_clear),
      .irq_enable      (irq_enable_q),
      .cmd_outstanding (cmd_outstanding_q),
      .cmd_op          (cmd_op_q),
      .cmd_chan        (cmd_chan_q),
      .cmd_error       (cmd_error_q),
      .refused_count   (refused_count_q),
      .irq_raw         (irq_raw_q),
      .irq             (irq)
  );

  assign chan_status_word = acc_addr_q[4] ? 32'(chan_status.next_chunk) : {
    16'h0,
    chan_error,
    3'b000,
    chan_outstanding,
    1'b0,
    chan_status.gen,
    chan_status.start_pending,
    chan_status.commit_pending,
    chan_status.update_pending,
    chan_status.busy,
    chan_status.active
  };

  // partner ports
  assign ctl.req_valid = ctl_valid_q;
  assign ctl.req_op = op_q;
  assign ctl.req_ch = chan_q;
  assign ctl.req_cfg = chan_cfg_t'(rows_q);

  always_comb begin
    ctl.req_start = '0;
    ctl.req_start.ch = chan_q;
    ctl.req_start.nco = nco_state_t'(rows_q[0]);
    ctl.req_start.chunk = rows_q[1][31:0];
    ctl.req_start.carr_rate = rows_q[1][63:32];
    ctl.req_start.code_rate = rows_q[1][95:64];
    ctl.req_start.lfsr = lfsr_states_t'(rows_q[1][207:96]);
  end

  assign chan_status.req_valid = status_req_q;
  assign chan_status.req_ch = chan_q;

  assign unit_req_valid = unit_valid_q;
  assign unit_sel = unit_sel_q;
  assign unit_req_write = acc_write_q;
  assign unit_req_addr = unit_addr_q;
  assign unit_req_wdata = acc_data_q;
  assign unit_req_wstrb = acc_strb_q;

  assign mem_wr.valid = mem_valid_q;
  assign mem_wr.target = stage_target_q;
  assign mem_wr.addr = stage_addr_q;
  assign mem_wr.data = stage_q;

  assign enable = enable_q;
  assign e5_mode = e5_mode_q;
  assign e5_mode_change = e5_change_q;
  assign if_rate = if_rate_q;

  for (genvar ring = 0; ring < N_HOST_RINGS; ring++) begin : g_ring_cfg
    assign ring_base[ring] = {ring_base_hi_q[ring], ring_base_lo_q[ring], 12'h000};
  end

  assign ring_enable = ring_enable_q;
  assign ring_size_log2 = ring_size_q;
  assign ring_rd_index = ring_rd_q;
  assign ring_cfg_reset = ring_cfg_reset_q;
  assign ring_rearm = ring_rearm_q;

endmodule
