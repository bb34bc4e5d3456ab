module rb_dec_vit
  import rb_pkg::*;
  import rb_dec_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    output logic                                       buf_rd_en,
    output logic           [       DEC_BUF_ADDR_W-4:0] buf_rd_addr,
    input  logic           [                     31:0] buf_rd_data,
    output logic                                       bit_valid,
    output logic           [      DEC_PART_BITS_W-1:0] bit_addr,
    output logic                                       bit_value,
    input  logic                                       start_valid,
    output logic                                       start_ready,
    input  logic                                       start_continuous,
    input  logic                                       start_zero,
    // verilator lint_off UNUSEDSIGNAL
    // the code type is checked at commit
    input  dec_code_ctrl_t                             start_code,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [           VIT_STEP_W-1:0] start_steps,
    input  logic           [           VIT_STEP_W-1:0] start_bits,
    input  logic           [       DEC_BUF_ADDR_W-1:0] start_base,
    input  logic           [VIT_STATES*VIT_SAVE_W-1:0] start_metrics,
    output logic                                       done_valid,
    output logic           [           VIT_COST_W-1:0] done_cost,
    output logic           [VIT_STATES*VIT_SAVE_W-1:0] done_metrics
);

  localparam int unsigned WordSymbols = 8;
  localparam int unsigned WordShift = 3;
  localparam int unsigned WordAddrW = DEC_BUF_ADDR_W - WordShift;
  localparam int unsigned WordCountW = WordAddrW + 1;
  localparam int unsigned BufWordW = WordSymbols * DEC_SOFT_W;
  localparam int unsigned QueueSymbols = 2 * WordSymbols;
  localparam int unsigned QueueW = QueueSymbols * DEC_SOFT_W;
  localparam int unsigned QueueCountW = $clog2(QueueSymbols + 1);
  localparam int unsigned StepSymbols = 2;
  localparam int unsigned BranchW = $clog2(2 * DEC_SOFT_MAX + 1);
  localparam int unsigned Candidates = 2 * VIT_STATES;
  localparam int unsigned RowAddrW = $clog2(VIT_STEPS_MAX);
  localparam int unsigned SkipW = WordShift;
  localparam int unsigned SymbolCountW = VIT_STEP_W + 1;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_FORWARD,
    PHASE_SEARCH,
    PHASE_TRACE,
    PHASE_FINISH
  } phase_t;

  phase_t                  phase_q;
  logic                    accept;

  // job settings
  logic                    continuous_q;
  logic   [VIT_STEP_W-1:0] steps_q;
  logic   [VIT_STEP_W-1:0] bits_q;
  logic   [     SkipW-1:0] skip_q;
  logic   [     VIT_K-1:0] g0_q;
  logic   [     VIT_K-1:0] g1_q;
  logic                    inv0_q;
  logic                    inv1_q;
  logic   [           1:0] outputs_q    [Candidates];
  logic   [           1:0] code_outputs [Candidates];

  assign start_ready = rst_n && phase_q == PHASE_IDLE;
  assign accept = start_valid && start_ready;

  // code outputs of every candidate r, o0 in bit 1 and o1 in bit 0
  always_comb begin
    for (int r = 0; r < Candidates; r++) begin
      code_outputs[r][1] = ^(VIT_K'(r) & g0_q) ^ inv0_q;
      code_outputs[r][0] = ^(VIT_K'(r) & g1_q) ^ inv1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      continuous_q <= start_continuous;
      steps_q <= start_steps;
      bits_q <= start_bits;
      skip_q <= start_base[SkipW-1:0];
      g0_q <= start_code.g0;
      g1_q <= start_code.g1;
      inv0_q <= start_code.inv0;
      inv1_q <= start_code.inv1;
    end
  end

  // the table settles the cycle after the start, well before the first branch costs
  always_ff @(posedge clk) begin
    outputs_q <= code_outputs;
  end

  // job buffer reads
  logic [   WordAddrW-1:0] word_addr_q;
  logic [  WordCountW-1:0] words_left_q;
  logic [  WordCountW-1:0] words_needed;
  logic                    read_pending_q;
  logic                    first_word_q;
  logic                    read_issue;

  logic [SymbolCountW-1:0] symbols_needed;

  assign symbols_needed = {start_steps, 1'b0} + SymbolCountW'(start_base[SkipW-1:0])
                          + SymbolCountW'(WordSymbols - 1);
  assign words_needed = WordCountW'(symbols_needed >> WordShift);

  // symbol queue, oldest symbol in the low bits and zeros above the count
  logic [     QueueW-1:0] queue_q;
  logic [QueueCountW-1:0] queue_count_q;
  logic [ VIT_STEP_W-1:0] pairs_left_q;
  logic                   pairs_remain_q;
  logic                   pop;
  logic [   BufWordW-1:0] incoming;
  logic [QueueCountW-1:0] incoming_count;
  logic [     QueueW-1:0] merged;
  logic [QueueCountW-1:0] merged_count;
  logic [     QueueW-1:0] queue_next;
  logic [QueueCountW-1:0] queue_count_next;

  // the arriving word joins first and the pair leaves after, so that the wide shift waits
  // on no decision of this cycle
  assign pop = pairs_remain_q && queue_count_q >= QueueCountW'(StepSymbols);
  assign incoming = first_word_q ? buf_rd_data >> (DEC_SOFT_W * skip_q) : buf_rd_data;
  assign incoming_count = first_word_q ? QueueCountW'(WordSymbols) - QueueCountW'(skip_q)
                                       : QueueCountW'(WordSymbols);

  always_comb begin
    merged = queue_q;
    merged_count = queue_count_q;
    if (read_pending_q) begin
      merged = queue_q | (QueueW'(incoming) << (DEC_SOFT_W * queue_count_q));
      merged_count = queue_count_q + incoming_count;
    end
    queue_next = merged;
    queue_count_next = merged_count;
    if (pop) begin
      queue_next = merged >> (StepSymbols * DEC_SOFT_W);
      queue_count_next = merged_count - QueueCountW'(StepSymbols);
    end
  end

  // one read in flight, issued only when its word fits whatever the queue keeps
  assign read_issue = phase_q == PHASE_FORWARD && words_left_q != '0 && !read_pending_q
                      && queue_count_q <= QueueCountW'(QueueSymbols - WordSymbols);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      first_word_q   <= 1'b0;
      words_left_q   <= '0;
      queue_count_q  <= '0;
      pairs_left_q   <= '0;
      pairs_remain_q <= 1'b0;
    end else if (accept) begin
      read_pending_q <= 1'b0;
      first_word_q   <= 1'b1;
      words_left_q   <= words_needed;
      queue_count_q  <= '0;
      pairs_left_q   <= start_steps;
      pairs_remain_q <= start_steps != '0;
    end else begin
      read_pending_q <= read_issue;
      if (read_pending_q) first_word_q <= 1'b0;
      if (read_issue) words_left_q <= words_left_q - 1'b1;
      queue_count_q <= queue_count_next;
      if (pop) begin
        pairs_left_q   <= pairs_left_q - 1'b1;
        pairs_remain_q <= pairs_left_q != VIT_STEP_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      word_addr_q <= start_base[DEC_BUF_ADDR_W-1:WordShift];
      queue_q <= '0;
    end else begin
      if (read_issue) word_addr_q <= word_addr_q + 1'b1;
      queue_q <= queue_next;
    end
  end

  assign buf_rd_en   = read_issue;
  assign buf_rd_addr = word_addr_q;

  // symbol pair of a step
  logic                         pair_valid_q;
  logic signed [DEC_SOFT_W-1:0] pair_q       [StepSymbols];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int symbol = 0; symbol < StepSymbols; symbol++) begin
        pair_q[symbol] <= queue_q[symbol*DEC_SOFT_W+:DEC_SOFT_W];
      end
    end
  end

  // branch costs
  logic [BranchW-1:0] symbol_cost    [StepSymbols] [2];
  logic [BranchW-1:0] output_cost    [          4];
  logic               branch_valid_q;
  logic [BranchW-1:0] branch_q       [ Candidates];

  always_comb begin
    for (int symbol = 0; symbol < StepSymbols; symbol++) begin
      symbol_cost[symbol][0] = pair_q[symbol] < 0 ? BranchW'(-pair_q[symbol]) : '0;
      symbol_cost[symbol][1] = pair_q[symbol] > 0 ? BranchW'(pair_q[symbol]) : '0;
    end
    for (int pattern = 0; pattern < 4; pattern++) begin
      output_cost[pattern] = symbol_cost[0][pattern>>1] + symbol_cost[1][pattern&1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      branch_valid_q <= 1'b0;
    end else begin
      branch_valid_q <= pair_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_q) begin
      for (int r = 0; r < Candidates; r++) begin
        branch_q[r] <= output_cost[outputs_q[r]];
      end
    end
  end

  // add, compare, select
  logic [VIT_METRIC_W-1:0] metric_q      [VIT_STATES];
  logic [VIT_METRIC_W-1:0] metric_next   [VIT_STATES];
  logic [  VIT_STATES-1:0] decision;
  logic [VIT_METRIC_W-1:0] metric_start  [VIT_STATES];
  logic [  VIT_STEP_W-1:0] acs_count_q;
  logic                    window_end_q;
  logic                    forward_end_q;
  logic                    write_valid_q;
  logic [    RowAddrW-1:0] write_addr_q;
  logic [  VIT_STATES-1:0] decision_q;

  always_comb begin
    for (int n = 0; n < VIT_STATES; n++) begin
      logic [VIT_METRIC_W-1:0] sum0;
      logic [VIT_METRIC_W-1:0] sum1;
      sum0 = metric_q[(2*n)%VIT_STATES] + VIT_METRIC_W'(branch_q[2*n]);
      sum1 = metric_q[(2*n+1)%VIT_STATES] + VIT_METRIC_W'(branch_q[2*n+1]);
      decision[n] = sum1 < sum0;
      metric_next[n] = decision[n] ? sum1 : sum0;
    end
  end

  always_comb begin
    for (int n = 0; n < VIT_STATES; n++) begin
      if (!start_continuous) begin
        metric_start[n] = n == 0 ? '0 : VIT_METRIC_W'(VIT_START_METRIC);
      end else if (start_zero) begin
        metric_start[n] = '0;
      end else begin
        metric_start[n] = VIT_METRIC_W'(start_metrics[n*VIT_SAVE_W+:VIT_SAVE_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      metric_q <= metric_start;
    end else if (branch_valid_q) begin
      metric_q <= metric_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acs_count_q   <= '0;
      window_end_q  <= 1'b0;
      forward_end_q <= 1'b0;
      write_valid_q <= 1'b0;
    end else if (accept) begin
      acs_count_q   <= '0;
      window_end_q  <= 1'b0;
      forward_end_q <= 1'b0;
      write_valid_q <= 1'b0;
    end else begin
      if (branch_valid_q) acs_count_q <= acs_count_q + 1'b1;
      window_end_q  <= branch_valid_q && continuous_q && acs_count_q == bits_q - 1'b1;
      forward_end_q <= branch_valid_q && acs_count_q == steps_q - 1'b1;
      write_valid_q <= branch_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (branch_valid_q) begin
      write_addr_q <= RowAddrW'(acs_count_q);
      decision_q   <= decision;
    end
  end

  // window cost after step W - 1 and the final minimum of a continuous job
  logic                               window_end;
  logic                               forward_end;
  logic                               search_valid;
  logic [VIT_STATES*VIT_METRIC_W-1:0] metric_flat;
  logic [           VIT_METRIC_W-1:0] snapshot_q   [VIT_STATES];
  logic                               min_valid;
  logic                               min_final;
  logic [           VIT_METRIC_W-1:0] min_metric;
  logic [            VIT_STATE_W-1:0] min_state;

  assign window_end   = window_end_q;
  assign forward_end  = forward_end_q;
  assign search_valid = phase_q == PHASE_FORWARD && continuous_q && (window_end || forward_end);

  always_comb begin
    for (int n = 0; n < VIT_STATES; n++) begin
      metric_flat[n*VIT_METRIC_W+:VIT_METRIC_W] = metric_q[n];
    end
  end

  always_ff @(posedge clk) begin
    if (window_end) snapshot_q <= metric_q;
  end

  rb_dec_vit_min u_min (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (search_valid),
      .in_final  (forward_end),
      .in_metrics(metric_flat),
      .out_valid (min_valid),
      .out_final (min_final),
      .out_metric(min_metric),
      .out_state (min_state)
  );

  // status of the job
  logic [VIT_METRIC_W-1:0] cost_q;
  logic [  VIT_SAVE_W-1:0] saved_q[VIT_STATES];

  always_ff @(posedge clk) begin
    if (accept) begin
      cost_q <= '0;
      for (int n = 0; n < VIT_STATES; n++) saved_q[n] <= '0;
    end else if (min_valid && !min_final) begin
      cost_q <= min_metric;
      for (int n = 0; n < VIT_STATES; n++) begin
        saved_q[n] <= VIT_SAVE_W'(snapshot_q[n] - min_metric);
      end
    end else if (forward_end && !continuous_q) begin
      cost_q <= metric_q[0];
    end
  end

  assign done_cost = VIT_COST_W'(cost_q);

  always_comb begin
    for (int n = 0; n < VIT_STATES; n++) begin
      done_metrics[n*VIT_SAVE_W+:VIT_SAVE_W] = saved_q[n];
    end
  end

  // survivor memory, one row of decisions per step
  logic                   trace_issue;
  logic [   RowAddrW-1:0] trace_addr_q;
  logic                   trace_reading_q;
  logic                   row_pending_q;
  logic [   RowAddrW-1:0] row_pending_step_q;
  logic [ VIT_STATES-1:0] row_rdata;
  logic                   row_valid_q;
  logic [   RowAddrW-1:0] row_step_q;
  logic [ VIT_STATES-1:0] row_q;
  logic [VIT_STATE_W-1:0] trace_state_q;
  logic                   trace_start;
  logic [VIT_STATE_W-1:0] trace_start_state;
  logic                   trace_last;

  rb_ram_sp #(
      .DEPTH(VIT_STEPS_MAX),
      .WIDTH(VIT_STATES)
  ) u_survivors (
      .clk  (clk),
      .en   (write_valid_q || trace_issue),
      .we   (write_valid_q),
      .addr (write_valid_q ? write_addr_q : trace_addr_q),
      .wdata(decision_q),
      .rdata(row_rdata)
  );

  // block traceback starts from state 0, a window from its lowest final metric
  assign trace_start = phase_q == PHASE_FORWARD && forward_end && !continuous_q
                       || phase_q == PHASE_SEARCH && min_valid && min_final;
  assign trace_start_state = continuous_q ? min_state : '0;
  assign trace_issue = phase_q == PHASE_TRACE && trace_reading_q;
  assign trace_last = row_valid_q && row_step_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trace_reading_q <= 1'b0;
      row_pending_q <= 1'b0;
      row_valid_q <= 1'b0;
    end else begin
      if (trace_start) begin
        trace_reading_q <= 1'b1;
      end else if (trace_issue && trace_addr_q == '0) begin
        trace_reading_q <= 1'b0;
      end
      row_pending_q <= trace_issue;
      row_valid_q   <= row_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (trace_start) begin
      trace_addr_q <= RowAddrW'(steps_q - 1'b1);
    end else if (trace_issue) begin
      trace_addr_q <= trace_addr_q - 1'b1;
    end
    row_pending_step_q <= trace_addr_q;
    row_step_q <= row_pending_step_q;
    row_q <= row_rdata;
  end

  always_ff @(posedge clk) begin
    if (trace_start) begin
      trace_state_q <= trace_start_state;
    end else if (row_valid_q) begin
      trace_state_q <= {trace_state_q[VIT_STATE_W-2:0], row_q[trace_state_q]};
    end
  end

  // decoded bits
  logic                       bit_valid_q;
  logic [DEC_PART_BITS_W-1:0] bit_addr_q;
  logic                       bit_value_q;
  logic                       done_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit_valid_q  <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      bit_valid_q  <= row_valid_q && VIT_STEP_W'(row_step_q) < bits_q;
      done_valid_q <= phase_q == PHASE_FINISH;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_q) begin
      bit_addr_q  <= DEC_PART_BITS_W'(row_step_q);
      bit_value_q <= trace_state_q[VIT_STATE_W-1];
    end
  end

  assign bit_valid  = bit_valid_q;
  assign bit_addr   = bit_addr_q;
  assign bit_value  = bit_value_q;
  assign done_valid = done_valid_q;

  // phases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else begin
      unique case (phase_q)
        PHASE_IDLE: if (accept) phase_q <= PHASE_FORWARD;
        PHASE_FORWARD: begin
          if (trace_start) begin
            phase_q <= PHASE_TRACE;
          end else if (forward_end) begin
            phase_q <= PHASE_SEARCH;
          end
        end
        PHASE_SEARCH: if (trace_start) phase_q <= PHASE_TRACE;
        PHASE_TRACE: if (trace_last) phase_q <= PHASE_FINISH;
        PHASE_FINISH: phase_q <= PHASE_IDLE;
        default: phase_q <= PHASE_IDLE;
      endcase
    end
  end

endmodule
