module rb_sched_ctx
  import rb_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32
) (
    input logic clk,
    input logic rst_n,

    // dispatched channel
    input  logic                  dispatch_valid,
    input  logic    [   CH_W-1:0] dispatch_ch,
    input  logic    [  GEN_W-1:0] dispatch_gen,
    input  logic    [CHUNK_W-1:0] dispatch_chunk,
    input  logic                  dispatch_first,
    input  stream_t               dispatch_lo,
    input  stream_t               dispatch_hi,
    output logic                  job_idle,

    // lanes
    output logic       [LANES-1:0] job_valid,
    output job_t                   job_data,
    input  logic       [LANES-1:0] job_ready,
    input  logic       [LANES-1:0] wb_valid,
    input  writeback_t             wb_data      [LANES],
    output logic       [LANES-1:0] wb_ready,
    output logic                   land_valid,
    output logic       [ CH_W-1:0] land_ch,
    output logic                   land_boundary,

    input logic [GEN_W-1:0] chan_gen[L1_CHANNELS+E5_CHANNELS],

    // commit and start writes
    input  logic                    commit_valid,
    input  logic         [CH_W-1:0] commit_ch,
    input  chan_cfg_t               commit_cfg,
    output logic                    commit_done,
    input  logic                    start_valid,
    input  logic         [CH_W-1:0] start_ch,
    input  nco_state_t              start_nco,
    input  lfsr_states_t            start_lfsr,
    output logic                    start_done,

    // loop-owned word
    input  logic                update_valid,
    input  logic                update_write,
    // verilator lint_off UNUSEDSIGNAL
    // a small build ignores the channel number's high bits
    input  logic     [CH_W-1:0] update_ch,
    // verilator lint_on UNUSEDSIGNAL
    input  nco_ctl_t            update_ctl,
    output logic                update_ready,

    input e5_mode_t                                e5_mode,
    input logic     [N_STREAMS-1:0][IF_RATE_W-1:0] if_rate
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int unsigned ChIdxW = Channels > 1 ? $clog2(Channels) : 1;
  localparam int unsigned CtxRows = 3 * Channels;
  localparam int unsigned CtxDepth = CtxRows <= 64 ? 64 : 256 * ((CtxRows + 255) / 256);
  localparam int unsigned CtxAddrW = $clog2(CtxDepth);
  localparam int unsigned WordW = 256;
  localparam int unsigned CtlW = $bits(nco_ctl_t);
  localparam int unsigned LoopW = 192;
  localparam int unsigned LoopDepth = Channels <= 16 ? 16 : 128 * ((Channels + 127) / 128);
  localparam int unsigned LoopAddrW = $clog2(LoopDepth);
  localparam int unsigned LfsrW = $bits(lfsr_states_t);
  localparam int unsigned LaneIdxW = LANES > 1 ? $clog2(LANES) : 1;
  localparam int unsigned ChSlots = 2 ** ChIdxW;
  localparam int unsigned CtxRams = 3;
  localparam int unsigned StepW = 2;
  localparam int unsigned LaneJobsW = 2;
  localparam logic [StepW-1:0] StepFirst = StepW'(0);
  localparam logic [StepW-1:0] StepSecond = StepW'(1);
  localparam logic [StepW-1:0] StepLast = StepW'(2);

  typedef enum logic [2:0] {
    OP_IDLE,
    OP_WRITEBACK,
    OP_JOB,
    OP_COMMIT,
    OP_START
  } op_t;

  // generations padded to every channel index, so that a read past the last channel gives zero in
  // simulation and netlist alike
  logic [GEN_W-1:0] gen_pad[ChSlots];

  for (genvar ch = 0; ch < ChSlots; ch++) begin : g_pad
    if (ch < Channels) begin : g_channel
      assign gen_pad[ch] = chan_gen[ch];
    end else begin : g_none
      assign gen_pad[ch] = '0;
    end
  end

  // dispatched job
  logic                       pending_q;
  logic                       read_wait_q;
  logic       [     CH_W-1:0] request_ch_q;
  logic       [    GEN_W-1:0] request_gen_q;
  logic       [  CHUNK_W-1:0] request_chunk_q;
  logic                       request_first_q;
  stream_t                    request_lo_q;
  stream_t                    request_hi_q;

  // sequencer
  op_t                        op_q;
  logic       [    StepW-1:0] step_q;
  logic       [     CH_W-1:0] op_ch_q;
  logic       [ CtxAddrW-1:0] op_row_q;
  logic       [ LaneIdxW-1:0] op_lane_q;
  logic                       op_stale_q;
  logic                       last_step;
  logic       [ LaneIdxW-1:0] round_robin_q;

  logic                       wb_any;
  logic       [ LaneIdxW-1:0] wb_pick;
  logic       [     CH_W-1:0] wb_pick_ch;
  logic       [    GEN_W-1:0] wb_pick_gen;
  dyn_state_t                 wb_served_dyn;
  logic                       wb_served_boundary;
  dyn_state_t                 write_dyn;
  logic       [  3*WordW-1:0] write_sums;

  // RAM ports
  logic                       ram_en             [CtxRams];
  logic                       ram_we             [CtxRams];
  logic       [ CtxAddrW-1:0] ram_addr           [CtxRams];
  logic       [    WordW-1:0] ram_wdata          [CtxRams];
  logic       [    WordW-1:0] ram_rdata          [CtxRams];
  logic                       loop_en;
  logic                       loop_we;
  logic       [LoopAddrW-1:0] loop_addr;
  logic       [    LoopW-1:0] loop_wdata;
  // verilator lint_off UNUSEDSIGNAL
  // the loop word is padded to whole macro slices
  logic       [    LoopW-1:0] loop_rdata;
  // verilator lint_on UNUSEDSIGNAL

  // job register
  logic                       read_valid_q;
  logic       [    WordW-1:0] sums_low_q;
  logic       [    WordW-1:0] sums_mid_q;
  logic       [    StepW-1:0] read_step_q;
  logic                       job_full_q;
  logic                       target_valid_q;
  logic       [ LaneIdxW-1:0] target_q;
  logic       [LaneJobsW-1:0] lane_jobs_q        [  LANES];
  logic                       transfer;
  logic                       target_found;
  logic       [ LaneIdxW-1:0] target_pick;

  assign job_idle = !pending_q;

  // round-robin writeback pick
  always_comb begin
    logic [LaneIdxW:0] index;
    wb_any  = 1'b0;
    wb_pick = '0;
    for (int offset = LANES - 1; offset >= 0; offset--) begin
      index = {1'b0, round_robin_q} + (LaneIdxW + 1)'(offset);
      if (index >= (LaneIdxW + 1)'(LANES)) index = index - (LaneIdxW + 1)'(LANES);
      if (wb_valid[index[LaneIdxW-1:0]]) begin
        wb_any  = 1'b1;
        wb_pick = index[LaneIdxW-1:0];
      end
    end
  end

  assign wb_pick_ch         = wb_data[wb_pick].ch;
  assign wb_pick_gen        = wb_data[wb_pick].gen;
  assign wb_served_dyn      = wb_data[op_lane_q].dyn;
  assign wb_served_boundary = wb_data[op_lane_q].boundary;

  always_comb begin
    case (op_q)
      OP_WRITEBACK: last_step = op_stale_q ? (step_q == StepFirst) : (step_q == StepLast);
      OP_COMMIT:    last_step = step_q == StepSecond;
      OP_IDLE:      last_step = 1'b0;
      default:      last_step = step_q == StepLast;
    endcase
  end

  // operation select and steps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q          <= OP_IDLE;
      step_q        <= '0;
      round_robin_q <= '0;
    end else if (op_q == OP_IDLE) begin
      step_q <= '0;
      if (wb_any) begin
        op_q          <= OP_WRITEBACK;
        round_robin_q <= wb_pick == LaneIdxW'(LANES - 1) ? '0 : wb_pick + 1'b1;
      end else if (read_wait_q) begin
        op_q <= OP_JOB;
      end else if (commit_valid) begin
        op_q <= OP_COMMIT;
      end else if (start_valid) begin
        op_q <= OP_START;
      end
    end else if (last_step) begin
      op_q <= OP_IDLE;
    end else begin
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (op_q == OP_IDLE) begin
      op_lane_q  <= wb_pick;
      op_stale_q <= wb_pick_gen != gen_pad[wb_pick_ch[ChIdxW-1:0]];
      if (wb_any) begin
        op_ch_q  <= wb_pick_ch;
        op_row_q <= CtxAddrW'(wb_pick_ch) + CtxAddrW'({wb_pick_ch, 1'b0});
      end else if (read_wait_q) begin
        op_ch_q  <= request_ch_q;
        op_row_q <= CtxAddrW'(request_ch_q) + CtxAddrW'({request_ch_q, 1'b0});
      end else if (commit_valid) begin
        op_ch_q  <= commit_ch;
        op_row_q <= CtxAddrW'(commit_ch) + CtxAddrW'({commit_ch, 1'b0});
      end else begin
        op_ch_q  <= start_ch;
        op_row_q <= CtxAddrW'(start_ch) + CtxAddrW'({start_ch, 1'b0});
      end
    end
  end

  // dynamic state to write
  always_comb begin
    if (op_q == OP_START) begin
      write_dyn.nco  = start_nco;
      write_dyn.sums = '0;
      write_dyn.lfsr = start_lfsr;
    end else begin
      write_dyn = wb_served_dyn;
    end
  end

  assign write_sums = write_dyn.sums;

  // context RAM accesses, word w in RAM w/3 at row 3c + w%3
  always_comb begin
    for (int ram = 0; ram < 3; ram++) begin
      ram_en[ram]    = 1'b0;
      ram_we[ram]    = 1'b0;
      ram_addr[ram]  = op_row_q;
      ram_wdata[ram] = '0;
    end
    loop_en    = 1'b0;
    loop_we    = 1'b0;
    loop_addr  = LoopAddrW'(update_ch);
    loop_wdata = LoopW'(update_ctl);

    case (op_q)
      OP_WRITEBACK, OP_START: begin
        if (!(op_q == OP_WRITEBACK && op_stale_q)) begin
          case (step_q)
            StepFirst: begin
              ram_en[0]    = 1'b1;
              ram_we[0]    = 1'b1;
              ram_addr[0]  = op_row_q + CtxAddrW'(2);
              ram_wdata[0] = WordW'(write_dyn.nco);
              ram_en[1]    = 1'b1;
              ram_we[1]    = 1'b1;
              ram_wdata[1] = write_sums[0*WordW+:WordW];
              ram_en[2]    = 1'b1;
              ram_we[2]    = 1'b1;
              ram_wdata[2] = WordW'(write_dyn.lfsr);
            end
            StepSecond: begin
              ram_en[1]    = 1'b1;
              ram_we[1]    = 1'b1;
              ram_addr[1]  = op_row_q + CtxAddrW'(1);
              ram_wdata[1] = write_sums[1*WordW+:WordW];
            end
            default: begin
              ram_en[1]    = 1'b1;
              ram_we[1]    = 1'b1;
              ram_addr[1]  = op_row_q + CtxAddrW'(2);
              ram_wdata[1] = write_sums[2*WordW+:WordW];
            end
          endcase
        end
      end
      OP_JOB: begin
        ram_en[0]   = 1'b1;
        ram_en[1]   = 1'b1;
        ram_addr[0] = op_row_q + CtxAddrW'(step_q);
        ram_addr[1] = op_row_q + CtxAddrW'(step_q);
        if (step_q == StepFirst) begin
          ram_en[2] = 1'b1;
          loop_en   = 1'b1;
          loop_addr = LoopAddrW'(op_ch_q);
        end
      end
      OP_COMMIT: begin
        ram_en[0]    = 1'b1;
        ram_we[0]    = 1'b1;
        ram_addr[0]  = op_row_q + CtxAddrW'(step_q);
        ram_wdata[0] = step_q == StepFirst ? commit_cfg.lane : commit_cfg.loop;
      end
      default: ;
    endcase

    if (update_valid && update_ready && update_write) begin
      loop_en = 1'b1;
      loop_we = 1'b1;
    end
  end

  assign update_ready = rst_n && !(op_q == OP_JOB && step_q == StepFirst);

  for (genvar ram = 0; ram < 3; ram++) begin : g_ctx_ram
    rb_ram_sp #(
        .DEPTH(CtxDepth),
        .WIDTH(WordW)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[ram]),
        .we   (ram_we[ram]),
        .addr (ram_addr[ram]),
        .wdata(ram_wdata[ram]),
        .rdata(ram_rdata[ram])
    );
  end

  rb_ram_sp #(
      .DEPTH(LoopDepth),
      .WIDTH(LoopW)
  ) u_loop_ram (
      .clk  (clk),
      .en   (loop_en),
      .we   (loop_we),
      .addr (loop_addr),
      .wdata(loop_wdata),
      .rdata(loop_rdata)
  );

  // writeback handshake and landing
  always_comb begin
    wb_ready = '0;
    if (op_q == OP_WRITEBACK && last_step) wb_ready[op_lane_q] = 1'b1;
  end

  assign land_valid    = op_q == OP_WRITEBACK && last_step;
  assign land_ch       = op_ch_q;
  assign land_boundary = wb_served_boundary;
  assign commit_done   = op_q == OP_COMMIT && last_step;
  assign start_done    = op_q == OP_START && last_step;

  // dispatch request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q   <= 1'b0;
      read_wait_q <= 1'b0;
    end else begin
      if (dispatch_valid) begin
        pending_q   <= 1'b1;
        read_wait_q <= 1'b1;
      end else begin
        if (transfer) pending_q <= 1'b0;
        if (op_q == OP_IDLE && !wb_any) read_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_valid) begin
      request_ch_q    <= dispatch_ch;
      request_gen_q   <= dispatch_gen;
      request_chunk_q <= dispatch_chunk;
      request_first_q <= dispatch_first;
      request_lo_q    <= dispatch_lo;
      request_hi_q    <= dispatch_hi;
    end
  end

  // job assembly
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= op_q == OP_JOB;
    end
    read_step_q <= step_q;
  end

  always_ff @(posedge clk) begin
    if (op_q == OP_IDLE && !wb_any && read_wait_q) begin
      job_data.ch         <= request_ch_q;
      job_data.gen        <= request_gen_q;
      job_data.band       <= request_ch_q >= CH_W'(L1_CHANNELS) ? BAND_E5 : BAND_L1;
      job_data.e5_mode    <= e5_mode;
      job_data.chunk      <= request_chunk_q;
      job_data.first      <= request_first_q;
      job_data.if_rate_lo <= if_rate[request_lo_q];
      job_data.if_rate_hi <= if_rate[request_hi_q];
    end
    if (read_valid_q) begin
      case (read_step_q)
        2'd0: begin
          job_data.cfg.lane <= ram_rdata[0];
          sums_low_q        <= ram_rdata[1];
          job_data.dyn.lfsr <= ram_rdata[2][LfsrW-1:0];
          job_data.ctl      <= loop_rdata[CtlW-1:0];
        end
        2'd1: begin
          job_data.cfg.loop <= ram_rdata[0];
          sums_mid_q        <= ram_rdata[1];
        end
        default: begin
          job_data.dyn.nco  <= ram_rdata[0];
          job_data.dyn.sums <= {ram_rdata[1], sums_mid_q, sums_low_q};
        end
      endcase
    end
  end

  // lane choice
  always_comb begin
    target_found = 1'b0;
    target_pick  = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (job_ready[lane]) begin
        target_found = 1'b1;
        target_pick  = LaneIdxW'(lane);
      end
    end
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (job_ready[lane] && lane_jobs_q[lane] == '0) target_pick = LaneIdxW'(lane);
    end
  end

  assign transfer = job_full_q && target_valid_q && job_ready[target_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_full_q     <= 1'b0;
      target_valid_q <= 1'b0;
    end else begin
      if (read_valid_q && read_step_q == StepLast) begin
        job_full_q <= 1'b1;
      end else if (transfer) begin
        job_full_q <= 1'b0;
      end
      if (transfer) begin
        target_valid_q <= 1'b0;
      end else if ((job_full_q || (read_valid_q && read_step_q == StepLast)) && !target_valid_q &&
                   target_found) begin
        target_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!target_valid_q) target_q <= target_pick;
  end

  always_comb begin
    job_valid = '0;
    if (job_full_q && target_valid_q) job_valid[target_q] = 1'b1;
  end

  // jobs held per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_jobs
    logic given;
    logic returned;

    assign given    = transfer && target_q == LaneIdxW'(lane);
    assign returned = wb_valid[lane] && wb_ready[lane];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_jobs_q[lane] <= '0;
      end else if (given && !returned) begin
        lane_jobs_q[lane] <= lane_jobs_q[lane] + 1'b1;
      end else if (returned && !given) begin
        lane_jobs_q[lane] <= lane_jobs_q[lane] - 1'b1;
      end
    end
  end

endmodule
