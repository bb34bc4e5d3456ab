module rb_intake_regs
  import rb_pkg::*;
  import rb_intake_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rb_reg_if.unit reg_bus,

    output path_cfg_t [N_PATHS-1:0] cfg,

    input logic                       status_valid,
    input path_status_t [N_PATHS-1:0] status
);

  localparam int unsigned BlockWords = 64;
  localparam int unsigned BlockW = $clog2(BlockWords);
  localparam int unsigned MappedWords = 256;
  localparam int unsigned GlobalBlock = 3;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned BlockSelW = 2;
  localparam int unsigned HistWordW = $clog2(HIST_BINS / 2);

  // setting fields
  localparam int unsigned CtrlDcShiftLsb = 0;
  localparam int unsigned CtrlBlankEnBit = 4;
  localparam int unsigned CtrlNotchEnBit = 5;
  localparam int unsigned CtrlNotchFreezeBit = 6;
  localparam int unsigned CtrlNotchStride = 2;
  localparam int unsigned CtrlAgcEnBit = 9;
  localparam int unsigned CtrlRequantLsb = 10;
  localparam int unsigned BlankThresholdLsb = 0;
  localparam int unsigned BlankHoldLsb = 16;
  localparam int unsigned NotchMuLsb = 0;
  localparam int unsigned NotchRLsb = 5;
  localparam int unsigned NotchStride = 8;
  localparam int unsigned AgcWindowLsb = 0;
  localparam int unsigned AgcBinLsb = 4;
  localparam int unsigned AgcShiftLsb = 8;
  localparam int unsigned AgcPresetLsb = 16;

  typedef enum logic [BlockW-1:0] {
    REG_CTRL          = 6'h00,
    REG_BLANK         = 6'h01,
    REG_NOTCH         = 6'h02,
    REG_AGC           = 6'h03,
    REG_AGC_TARGET    = 6'h04,
    REG_NOTCH0_PRESET = 6'h05,
    REG_NOTCH1_PRESET = 6'h06,
    REG_HIST0         = 6'h08,
    REG_HIST1         = 6'h09,
    REG_HIST2         = 6'h0A,
    REG_HIST3         = 6'h0B,
    REG_AGC_STATUS    = 6'h0C,
    REG_BLANK_COUNT   = 6'h0D,
    REG_NOTCH0_Z      = 6'h0E,
    REG_NOTCH1_Z      = 6'h0F,
    REG_DC            = 6'h10
  } path_reg_t;

  typedef enum logic [BlockW-1:0] {
    REG_STATUS_HOLD  = 6'h00,
    REG_STATUS_COUNT = 6'h01
  } global_reg_t;

  // writable bits
  localparam logic [REG_DATA_W-1:0] MaskCtrl = REG_DATA_W'('h0000_0FFF);
  localparam logic [REG_DATA_W-1:0] MaskBlank = REG_DATA_W'('h00FF_0FFF);
  localparam logic [REG_DATA_W-1:0] MaskNotch = REG_DATA_W'('h0000_FFFF);
  localparam logic [REG_DATA_W-1:0] MaskAgc = REG_DATA_W'('h00FF_0F7F);
  localparam logic [REG_DATA_W-1:0] MaskTarget = REG_DATA_W'('h0000_FFFF);
  localparam logic [REG_DATA_W-1:0] MaskPreset = REG_DATA_W'('hFFFF_FFFF);

  typedef struct packed {
    logic [REG_DATA_W-1:0] ctrl;
    logic [REG_DATA_W-1:0] blank;
    logic [REG_DATA_W-1:0] notch;
    logic [REG_DATA_W-1:0] agc;
    logic [REG_DATA_W-1:0] target;
    logic [NOTCHES-1:0][REG_DATA_W-1:0] preset;
  } path_regs_t;

  path_regs_t regs_q[N_PATHS];
  logic [NOTCHES-1:0][PRESET_COUNT_W-1:0] preset_count_q[N_PATHS];
  path_status_t [N_PATHS-1:0] copy_q;
  logic hold_q;
  logic [CountWidth-1:0] count_q;

  logic take;
  logic [BlockSelW-1:0] block;
  logic [BlockW-1:0] index;
  logic in_range;
  logic path_block;
  logic global_block;
  logic [REG_DATA_W-1:0] strobe_mask;
  logic [REG_DATA_W-1:0] read_data;
  logic read_ok;
  logic write_ok;
  path_regs_t read_regs;
  path_status_t read_status;

  assign reg_bus.req_ready = rst_n;
  assign take = reg_bus.req_valid && rst_n;

  // decode
  assign in_range = reg_bus.req_addr < REG_ADDR_W'(MappedWords);
  assign block = reg_bus.req_addr[BlockW+:BlockSelW];
  assign index = reg_bus.req_addr[BlockW-1:0];
  assign path_block = in_range && block != BlockSelW'(GlobalBlock);
  assign global_block = in_range && block == BlockSelW'(GlobalBlock);

  for (genvar b = 0; b < REG_STRB_W; b++) begin : g_strobe
    assign strobe_mask[BYTE_W*b+:BYTE_W] = {BYTE_W{reg_bus.req_wstrb[b]}};
  end

  always_comb begin
    read_regs   = regs_q[0];
    read_status = copy_q[0];
    for (int p = 1; p < N_PATHS; p++) begin
      if (block == BlockSelW'(p)) begin
        read_regs   = regs_q[p];
        read_status = copy_q[p];
      end
    end
  end

  // read data
  always_comb begin
    read_data = '0;
    read_ok   = 1'b1;
    write_ok  = 1'b1;
    if (path_block) begin
      case (index)
        REG_CTRL: read_data = read_regs.ctrl;
        REG_BLANK: read_data = read_regs.blank;
        REG_NOTCH: read_data = read_regs.notch;
        REG_AGC: read_data = read_regs.agc;
        REG_AGC_TARGET: read_data = read_regs.target;
        REG_NOTCH0_PRESET: read_data = read_regs.preset[0];
        REG_NOTCH1_PRESET: read_data = read_regs.preset[1];
        REG_HIST0, REG_HIST1, REG_HIST2, REG_HIST3: begin
          read_data = {
            read_status.hist[2*index[HistWordW-1:0]+1], read_status.hist[2*index[HistWordW-1:0]]
          };
          write_ok = 1'b0;
        end
        REG_AGC_STATUS: begin
          read_data = REG_DATA_W'({read_status.windows, read_status.gain});
          write_ok  = 1'b0;
        end
        REG_BLANK_COUNT: begin
          read_data = read_status.blanked;
          write_ok  = 1'b0;
        end
        REG_NOTCH0_Z: begin
          read_data = {read_status.z_im[0], read_status.z_re[0]};
          write_ok  = 1'b0;
        end
        REG_NOTCH1_Z: begin
          read_data = {read_status.z_im[1], read_status.z_re[1]};
          write_ok  = 1'b0;
        end
        REG_DC: begin
          read_data = {read_status.dc_q, read_status.dc_i};
          write_ok  = 1'b0;
        end
        default: begin
          read_ok  = 1'b0;
          write_ok = 1'b0;
        end
      endcase
    end else if (global_block) begin
      case (index)
        REG_STATUS_HOLD: read_data = REG_DATA_W'(hold_q);
        REG_STATUS_COUNT: begin
          read_data = REG_DATA_W'(count_q);
          write_ok  = 1'b0;
        end
        default: begin
          read_ok  = 1'b0;
          write_ok = 1'b0;
        end
      endcase
    end else begin
      read_ok  = 1'b0;
      write_ok = 1'b0;
    end
  end

  function automatic logic [REG_DATA_W-1:0] merge(
      input logic [REG_DATA_W-1:0] old, input logic [REG_DATA_W-1:0] data,
      input logic [REG_DATA_W-1:0] strobe, input logic [REG_DATA_W-1:0] mask);
    return (old & ~(strobe & mask)) | (data & strobe & mask);
  endfunction

  // setting registers
  for (genvar p = 0; p < N_PATHS; p++) begin : g_path
    logic write_here;
    assign write_here =
        take && reg_bus.req_write && write_ok && path_block && block == BlockSelW'(p);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        regs_q[p] <= '{
            agc: REG_DATA_W'(PATH_CFG_RESET.agc_preset) << AgcPresetLsb,
            preset: {NOTCHES{REG_DATA_W'(Z_PRESET_RESET)}},
            default: '0
        };
      end else if (write_here) begin
        case (index)
          REG_CTRL:
          regs_q[p].ctrl <= merge(regs_q[p].ctrl, reg_bus.req_wdata, strobe_mask, MaskCtrl);
          REG_BLANK:
          regs_q[p].blank <= merge(regs_q[p].blank, reg_bus.req_wdata, strobe_mask, MaskBlank);
          REG_NOTCH:
          regs_q[p].notch <= merge(regs_q[p].notch, reg_bus.req_wdata, strobe_mask, MaskNotch);
          REG_AGC: regs_q[p].agc <= merge(regs_q[p].agc, reg_bus.req_wdata, strobe_mask, MaskAgc);
          REG_AGC_TARGET:
          regs_q[p].target <= merge(regs_q[p].target, reg_bus.req_wdata, strobe_mask, MaskTarget);
          REG_NOTCH0_PRESET: begin
            regs_q[p].preset[0] <=
                merge(regs_q[p].preset[0], reg_bus.req_wdata, strobe_mask, MaskPreset);
          end
          REG_NOTCH1_PRESET: begin
            regs_q[p].preset[1] <=
                merge(regs_q[p].preset[1], reg_bus.req_wdata, strobe_mask, MaskPreset);
          end
          default: ;
        endcase
      end
    end

    // each preset write loads the filter once
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        preset_count_q[p] <= '0;
      end else if (write_here && index == REG_NOTCH0_PRESET) begin
        preset_count_q[p][0] <= preset_count_q[p][0] + PRESET_COUNT_W'(1);
      end else if (write_here && index == REG_NOTCH1_PRESET) begin
        preset_count_q[p][1] <= preset_count_q[p][1] + PRESET_COUNT_W'(1);
      end
    end

    // front-end fields
    assign cfg[p].dc_shift = regs_q[p].ctrl[CtrlDcShiftLsb+:DC_SHIFT_W];
    assign cfg[p].blank_en = regs_q[p].ctrl[CtrlBlankEnBit];
    assign cfg[p].notch_en = {
      regs_q[p].ctrl[CtrlNotchEnBit+CtrlNotchStride], regs_q[p].ctrl[CtrlNotchEnBit]
    };
    assign cfg[p].notch_freeze = {
      regs_q[p].ctrl[CtrlNotchFreezeBit+CtrlNotchStride], regs_q[p].ctrl[CtrlNotchFreezeBit]
    };
    assign cfg[p].agc_en = regs_q[p].ctrl[CtrlAgcEnBit];
    assign cfg[p].requant_shift = regs_q[p].ctrl[CtrlRequantLsb+:REQUANT_SHIFT_W];
    assign cfg[p].blank_threshold = regs_q[p].blank[BlankThresholdLsb+:BLANK_THRESHOLD_W];
    assign cfg[p].blank_hold = regs_q[p].blank[BlankHoldLsb+:BLANK_HOLD_W];
    assign cfg[p].notch_mu = {
      regs_q[p].notch[NotchStride+NotchMuLsb+:NOTCH_MU_W], regs_q[p].notch[NotchMuLsb+:NOTCH_MU_W]
    };
    assign cfg[p].notch_r = {
      regs_q[p].notch[NotchStride+NotchRLsb+:NOTCH_R_W], regs_q[p].notch[NotchRLsb+:NOTCH_R_W]
    };
    assign cfg[p].agc_window = regs_q[p].agc[AgcWindowLsb+:AGC_WINDOW_W];
    assign cfg[p].agc_bin = regs_q[p].agc[AgcBinLsb+:AGC_BIN_W];
    assign cfg[p].agc_shift = regs_q[p].agc[AgcShiftLsb+:AGC_SHIFT_W];
    assign cfg[p].agc_preset = regs_q[p].agc[AgcPresetLsb+:GAIN_W];
    assign cfg[p].agc_target = regs_q[p].target[AGC_TARGET_W-1:0];
    assign cfg[p].preset_re = {regs_q[p].preset[1][Z_W-1:0], regs_q[p].preset[0][Z_W-1:0]};
    assign cfg[p].preset_im = {regs_q[p].preset[1][2*Z_W-1:Z_W], regs_q[p].preset[0][2*Z_W-1:Z_W]};
    assign cfg[p].preset_count = preset_count_q[p];
  end

  // status copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (take && reg_bus.req_write && global_block && index == REG_STATUS_HOLD &&
                 reg_bus.req_wstrb[0]) begin
      hold_q <= reg_bus.req_wdata[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_q  <= '0;
      count_q <= '0;
    end else if (status_valid && !hold_q) begin
      copy_q  <= status;
      count_q <= count_q + CountWidth'(1);
    end
  end

  // answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_bus.resp_valid <= 1'b0;
      reg_bus.resp_err   <= 1'b0;
      reg_bus.resp_rdata <= '0;
    end else begin
      reg_bus.resp_valid <= take;
      reg_bus.resp_err   <= take && (reg_bus.req_write ? !write_ok : !read_ok);
      reg_bus.resp_rdata <= take && !reg_bus.req_write && read_ok ? read_data : '0;
    end
  end

endmodule
