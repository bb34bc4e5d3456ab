module rb_acq_regs
  import rb_pkg::*;
  import rb_acq_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
           rb_reg_if.unit                    regs,
    input  logic          [   N_STREAMS-1:0] stream_running,
    input  logic                             busy,
    input  logic                             snapshot_phase,
    input  logic                             search_phase,
    input  logic                             snap_valid,
    input  logic          [       SEQ_W-1:0] count,
    input  logic          [ACQ_CYCLES_W-1:0] last_cycles,
    output acq_cfg_t                         cfg,
    output logic                             start,
    output logic                             start_reuse,
    output logic                             abort_req
);

  localparam int unsigned RegIndexW = 5;

  typedef enum logic [RegIndexW-1:0] {
    ADDR_CTRL      = 5'h00,
    ADDR_STATUS    = 5'h01,
    ADDR_SNAP_CFG  = 5'h02,
    ADDR_SNAP_FREQ = 5'h03,
    ADDR_CODE_CFG  = 5'h04,
    ADDR_CODE_LEN  = 5'h05,
    ADDR_PERIOD    = 5'h06,
    ADDR_CODE_RATE = 5'h07,
    ADDR_LFSR_INIT = 5'h08,
    ADDR_SHAPE     = 5'h09,
    ADDR_HYP_LO    = 5'h0A,
    ADDR_HYP_HI    = 5'h0B,
    ADDR_BIN_FIRST = 5'h0C,
    ADDR_BIN_STEP  = 5'h0D,
    ADDR_BIN_COUNT = 5'h0E,
    ADDR_SCALE_FWD = 5'h0F,
    ADDR_SCALE_INV = 5'h10,
    ADDR_CYCLES    = 5'h11
  } reg_addr_t;

  localparam int unsigned MinCodeLen = 511;
  localparam int unsigned MinPeriod = 512;
  localparam int unsigned MaxHypPlusPeriods = 65;

  // register fields
  localparam int unsigned CtrlStartBit = 0;
  localparam int unsigned CtrlReuseBit = 2;
  localparam int unsigned SnapStreamLsb = 0;
  localparam int unsigned SnapDecimLsb = 4;
  localparam int unsigned SnapShiftLsb = 8;
  localparam int unsigned SnapWordsLsb = 16;
  localparam int unsigned CodeSlotLsb = 0;
  localparam int unsigned CodeSymLsb = 8;
  localparam int unsigned CodeChanLsb = 16;
  localparam int unsigned LfsrALsb = 0;
  localparam int unsigned LfsrBLsb = 16;
  localparam int unsigned ShapePeriodsLsb = 0;
  localparam int unsigned ShapeBlocksLsb = 8;
  localparam int unsigned ShapeHypsLsb = 16;
  localparam int unsigned MaskLsb = 0;
  localparam int unsigned MaskReplicaLsb = 16;
  localparam int unsigned ProductShiftLsb = 16;

  acq_cfg_t cfg_q;
  logic resp_valid_q;
  logic resp_err_q;
  logic [REG_DATA_W-1:0] resp_rdata_q;
  logic take;
  logic mapped;
  logic [REG_DATA_W-1:0] read_value;
  logic start_ok;
  logic write_ok;
  logic start_q;
  logic reuse_q;
  logic abort_q;
  reg_addr_t addr;
  logic engaged;

  assign regs.req_ready = rst_n;
  assign take = regs.req_valid && rst_n;
  assign mapped = regs.req_addr[REG_ADDR_W-1:RegIndexW] == '0 &&
      regs.req_addr[RegIndexW-1:0] <= ADDR_CYCLES;
  assign addr = reg_addr_t'(regs.req_addr[RegIndexW-1:0]);

  // a start taken in the previous cycle counts as busy already
  assign engaged = busy || start_q;

  // start checks
  always_comb begin
    start_ok = !engaged && cfg_q.periods != '0 && cfg_q.blocks != '0 && cfg_q.hyps != '0 &&
        cfg_q.bin_count != '0 && cfg_q.sym != '0 &&
        (HYP_W + 1)'(cfg_q.hyps) + (HYP_W + 1)'(cfg_q.periods) <= (HYP_W + 1)'(MaxHypPlusPeriods) &&
        cfg_q.code_len >= CODE_LEN_W'(MinCodeLen) && cfg_q.period >= PERIOD_W'(MinPeriod) &&
        cfg_q.period > PERIOD_W'(cfg_q.code_len);
    if (regs.req_wdata[CtrlReuseBit]) start_ok = start_ok && snap_valid;
    else start_ok = start_ok && stream_running[cfg_q.stream];
  end

  always_comb begin
    write_ok = mapped && regs.req_wstrb == '1;
    if (addr == ADDR_CTRL) begin
      if (regs.req_wdata[CtrlStartBit]) write_ok = write_ok && start_ok;
    end else begin
      write_ok = write_ok && !engaged && addr != ADDR_STATUS && addr != ADDR_CYCLES;
    end
  end

  // read values
  always_comb begin
    read_value = '0;
    unique case (addr)
      ADDR_STATUS: read_value = {count, 12'd0, snap_valid, search_phase, snapshot_phase, engaged};
      ADDR_SNAP_CFG: begin
        read_value[SnapStreamLsb+:$bits(cfg_q.stream)] = cfg_q.stream;
        read_value[SnapDecimLsb+:$bits(cfg_q.decim)]   = cfg_q.decim;
        read_value[SnapShiftLsb+:$bits(cfg_q.shift)]   = cfg_q.shift;
        read_value[SnapWordsLsb+:$bits(cfg_q.words)]   = cfg_q.words;
      end
      ADDR_SNAP_FREQ: read_value = cfg_q.freq;
      ADDR_CODE_CFG: begin
        read_value[CodeSlotLsb+:$bits(cfg_q.slot)] = cfg_q.slot;
        read_value[CodeSymLsb+:$bits(cfg_q.sym)]   = cfg_q.sym;
        read_value[CodeChanLsb+:$bits(cfg_q.ch)]   = cfg_q.ch;
      end
      ADDR_CODE_LEN: read_value = REG_DATA_W'(cfg_q.code_len);
      ADDR_PERIOD: read_value = REG_DATA_W'(cfg_q.period);
      ADDR_CODE_RATE: read_value = cfg_q.code_rate;
      ADDR_LFSR_INIT: begin
        read_value[LfsrALsb+:$bits(cfg_q.lfsr_a)] = cfg_q.lfsr_a;
        read_value[LfsrBLsb+:$bits(cfg_q.lfsr_b)] = cfg_q.lfsr_b;
      end
      ADDR_SHAPE: begin
        read_value[ShapePeriodsLsb+:PERIODS_W] = cfg_q.periods;
        read_value[ShapeBlocksLsb+:BLOCKS_W] = cfg_q.blocks;
        read_value[ShapeHypsLsb+:HYP_W] = cfg_q.hyps;
      end
      ADDR_HYP_LO: read_value = cfg_q.pattern[REG_DATA_W-1:0];
      ADDR_HYP_HI: read_value = cfg_q.pattern[PATTERN_W-1:REG_DATA_W];
      ADDR_BIN_FIRST: read_value = cfg_q.bin_first;
      ADDR_BIN_STEP: read_value = cfg_q.bin_step;
      ADDR_BIN_COUNT: read_value = REG_DATA_W'(cfg_q.bin_count);
      ADDR_SCALE_FWD: begin
        read_value[MaskLsb+:FFT_LOG2] = cfg_q.mask_signal;
        read_value[MaskReplicaLsb+:FFT_LOG2] = cfg_q.mask_replica;
      end
      ADDR_SCALE_INV: begin
        read_value[MaskLsb+:FFT_LOG2] = cfg_q.mask_inverse;
        read_value[ProductShiftLsb+:SHIFT_W] = cfg_q.product_shift;
      end
      ADDR_CYCLES: read_value = last_cycles;
      default: read_value = '0;
    endcase
  end

  // register writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (take && regs.req_write && write_ok) begin
      unique case (addr)
        ADDR_SNAP_CFG: begin
          cfg_q.stream <= regs.req_wdata[SnapStreamLsb+:$bits(cfg_q.stream)];
          cfg_q.decim  <= regs.req_wdata[SnapDecimLsb+:$bits(cfg_q.decim)];
          cfg_q.shift  <= regs.req_wdata[SnapShiftLsb+:$bits(cfg_q.shift)];
          cfg_q.words  <= regs.req_wdata[SnapWordsLsb+:$bits(cfg_q.words)];
        end
        ADDR_SNAP_FREQ: cfg_q.freq <= regs.req_wdata;
        ADDR_CODE_CFG: begin
          cfg_q.slot <= regs.req_wdata[CodeSlotLsb+:$bits(cfg_q.slot)];
          cfg_q.sym  <= regs.req_wdata[CodeSymLsb+:$bits(cfg_q.sym)];
          cfg_q.ch   <= regs.req_wdata[CodeChanLsb+:$bits(cfg_q.ch)];
        end
        ADDR_CODE_LEN: cfg_q.code_len <= regs.req_wdata[CODE_LEN_W-1:0];
        ADDR_PERIOD: cfg_q.period <= regs.req_wdata[PERIOD_W-1:0];
        ADDR_CODE_RATE: cfg_q.code_rate <= regs.req_wdata;
        ADDR_LFSR_INIT: begin
          cfg_q.lfsr_a <= regs.req_wdata[LfsrALsb+:$bits(cfg_q.lfsr_a)];
          cfg_q.lfsr_b <= regs.req_wdata[LfsrBLsb+:$bits(cfg_q.lfsr_b)];
        end
        ADDR_SHAPE: begin
          cfg_q.periods <= regs.req_wdata[ShapePeriodsLsb+:PERIODS_W];
          cfg_q.blocks <= regs.req_wdata[ShapeBlocksLsb+:BLOCKS_W];
          cfg_q.hyps <= regs.req_wdata[ShapeHypsLsb+:HYP_W];
        end
        ADDR_HYP_LO: cfg_q.pattern[REG_DATA_W-1:0] <= regs.req_wdata;
        ADDR_HYP_HI: cfg_q.pattern[PATTERN_W-1:REG_DATA_W] <= regs.req_wdata;
        ADDR_BIN_FIRST: cfg_q.bin_first <= regs.req_wdata;
        ADDR_BIN_STEP: cfg_q.bin_step <= regs.req_wdata;
        ADDR_BIN_COUNT: cfg_q.bin_count <= regs.req_wdata[BIN_W-1:0];
        ADDR_SCALE_FWD: begin
          cfg_q.mask_signal  <= regs.req_wdata[MaskLsb+:FFT_LOG2];
          cfg_q.mask_replica <= regs.req_wdata[MaskReplicaLsb+:FFT_LOG2];
        end
        ADDR_SCALE_INV: begin
          cfg_q.mask_inverse  <= regs.req_wdata[MaskLsb+:FFT_LOG2];
          cfg_q.product_shift <= regs.req_wdata[ProductShiftLsb+:SHIFT_W];
        end
        default: ;
      endcase
    end
  end

  // answers and commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
      resp_err_q <= 1'b0;
      resp_rdata_q <= '0;
      start_q <= 1'b0;
      reuse_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      resp_valid_q <= take;
      resp_err_q <= take && (regs.req_write ? !write_ok : !mapped);
      resp_rdata_q <= take && !regs.req_write ? read_value : '0;
      start_q <= take && regs.req_write && write_ok && addr == ADDR_CTRL && regs.req_wdata[0];
      reuse_q <= regs.req_wdata[2];
      abort_q <= take && regs.req_write && write_ok && addr == ADDR_CTRL && !regs.req_wdata[0] &&
          regs.req_wdata[1] && engaged;
    end
  end

  assign regs.resp_valid = resp_valid_q;
  assign regs.resp_err = resp_err_q;
  assign regs.resp_rdata = resp_rdata_q;
  assign cfg = cfg_q;
  assign start = start_q;
  assign start_reuse = reuse_q;
  assign abort_req = abort_q;

endmodule
