module rb_comb_cn0
  import rb_pkg::*;
(
    input  logic                             clk,
    input  logic                             restart,
    input  logic       [    CN0_POWER_W-1:0] power,
    input  logic       [   CN0_SQUARE_W-1:0] power_square,
    input  cn0_block_t                       block_prev,
    input  cn0_ctl_t                         ctl,
    input  logic       [CN0_THRESHOLD_W-1:0] threshold,
    input  logic                             two_lobes,
    input  logic       [                3:0] ms_log2,
    output cn0_block_t                       block,
    output logic       [          CN0_W-1:0] cn0,
    output logic                             code_lock
);

  // pipeline latencies
  localparam int Latency = 12;
  localparam int StepWide = 3;
  localparam int StepLogSum = 4;
  localparam int StepLogNoise = 7;
  localparam int StepLogSignal = 7;
  localparam int StepGauss = 9;
  localparam int StepProduct = 11;

  localparam int WideW = 2 * CN0_SUM_W;
  localparam int SignalW = WideW + 2;
  localparam int LogW = $clog2(WideW) + CN0_LOG_FRAC_W + 1;
  localparam int RatioW = LogW + 2;
  localparam int HalfW = CN0_SUM_W / 2;
  localparam int ScaleW = RatioW + 17;
  localparam int GaussIndexW = $clog2(CN0_GAUSS_STEPS);
  localparam int GaussStepW = 8;
  localparam int GaussFracW = CN0_LOG_FRAC_W - 1 - GaussStepW;
  localparam int GaussProductW = CN0_LOG_ENTRY_W + GaussStepW + 1;
  localparam logic [LogW-1:0] GaussEnd = LogW'(CN0_GAUSS_STEPS) << (CN0_LOG_FRAC_W - 1);
  localparam logic [CN0_W-1:0] Cn0Max = '1;
  // 10*log10(2) with 14 fraction bits, and 30 dB with 8
  localparam logic signed [16:0] DecibelScale = 17'sd49321;
  localparam int DecibelShift = 18;
  localparam logic signed [ScaleW-1:0] MillisecondOffset = ScaleW'(7680);

  typedef struct packed {
    logic                              close;
    logic                              short_close;
    logic                              two_lobes;
    logic [MS_LOG2_W-1:0]              ms_log2;
    logic [CN0_THRESHOLD_W-1:0]        threshold;
    logic [CN0_THRESHOLD_W-1:0]        hysteresis;
    logic [CN0_W-1:0]                  estimate;
    logic                              lock;
    logic [CN0_AVG_W-1:0]              avg_log2;
    logic [CN0_BLOCK_W-1:0]            dumps;
    logic [CN0_SHORT_SQUARE_SUM_W-1:0] short_square_total;
    logic [CN0_SHORT_SUM_W-1:0]        short_total;
    logic [CN0_SQUARE_SUM_W-1:0]       square_total;
    logic [CN0_SUM_W-1:0]              total;
  } carry_t;

  // block decision
  logic [CN0_AVG_W-1:0] avg_log2;
  logic full;
  logic fresh;
  logic short_close;
  logic short_fresh;
  logic [CN0_AVG_W-1:0] estimate_log2;
  logic [CN0_SUM_W-1:0] estimate_total;
  logic [CN0_SQUARE_SUM_W-1:0] estimate_square_total;

  always_comb begin
    avg_log2 = ctl.avg_log2;
    if (avg_log2 < CN0_AVG_W'(CN0_AVG_MIN)) avg_log2 = CN0_AVG_W'(CN0_AVG_MIN);
    if (avg_log2 > CN0_AVG_W'(CN0_AVG_MAX)) avg_log2 = CN0_AVG_W'(CN0_AVG_MAX);
    full = !restart && block_prev.avg_log2 == avg_log2 &&
        block_prev.dumps == CN0_BLOCK_W'(1) << avg_log2;
    fresh = restart || block_prev.avg_log2 != avg_log2 || full;

    // a short block closes at every multiple of its length inside a longer block
    short_close = !restart && block_prev.avg_log2 == avg_log2 && !full &&
        avg_log2 > CN0_AVG_W'(CN0_SHORT_LOG2) && block_prev.dumps[CN0_SHORT_LOG2-1:0] == '0 &&
        block_prev.dumps != '0;
    short_fresh = fresh || short_close;

    if (full) begin
      estimate_log2 = avg_log2;
      estimate_total = block_prev.total;
      estimate_square_total = block_prev.square_total;
    end else begin
      estimate_log2 = CN0_AVG_W'(CN0_SHORT_LOG2);
      estimate_total = CN0_SUM_W'(block_prev.short_total);
      estimate_square_total = CN0_SQUARE_SUM_W'(block_prev.short_square_total);
    end
  end

  // new block sums
  carry_t carry_q[1:Latency];

  always_ff @(posedge clk) begin
    carry_q[1].close <= full;
    carry_q[1].short_close <= short_close;
    carry_q[1].two_lobes <= two_lobes;
    carry_q[1].ms_log2 <= ms_log2;
    carry_q[1].threshold <= threshold;
    carry_q[1].hysteresis <= ctl.hysteresis;
    carry_q[1].estimate <= restart ? '0 : block_prev.estimate;
    carry_q[1].lock <= restart ? 1'b0 : block_prev.lock;
    carry_q[1].avg_log2 <= avg_log2;
    carry_q[1].dumps <= fresh ? CN0_BLOCK_W'(1) : block_prev.dumps + 1'b1;
    carry_q[1].square_total <= fresh ? CN0_SQUARE_SUM_W'(power_square) :
        block_prev.square_total + CN0_SQUARE_SUM_W'(power_square);
    carry_q[1].total <= fresh ? CN0_SUM_W'(power) : block_prev.total + CN0_SUM_W'(power);
    carry_q[1].short_square_total <= short_fresh ? CN0_SHORT_SQUARE_SUM_W'(power_square) :
        block_prev.short_square_total + CN0_SHORT_SQUARE_SUM_W'(power_square);
    carry_q[1].short_total <= short_fresh ? CN0_SHORT_SUM_W'(power) :
        block_prev.short_total + CN0_SHORT_SUM_W'(power);
    for (int step = 2; step <= Latency; step++) carry_q[step] <= carry_q[step-1];
  end

  // squared sum
  // Both candidate sums are squared and the block decision only selects the products, because
  // the decision and a 16 x 16 product do not fit one cycle together.
  logic [CN0_SUM_W-1:0] short_sum;
  logic [HalfW-1:0] long_low;
  logic [HalfW-1:0] long_high;
  logic [HalfW-1:0] short_low;
  logic [HalfW-1:0] short_high;
  logic [2*HalfW-1:0] square_low_q;
  logic [2*HalfW-1:0] square_cross_q;
  logic [2*HalfW-1:0] square_high_q;
  logic [WideW-1:0] scaled_q;
  logic [CN0_SUM_W-1:0] sum_q[1:StepWide];

  assign short_sum  = CN0_SUM_W'(block_prev.short_total);
  assign long_low   = block_prev.total[HalfW-1:0];
  assign long_high  = block_prev.total[CN0_SUM_W-1:HalfW];
  assign short_low  = short_sum[HalfW-1:0];
  assign short_high = short_sum[CN0_SUM_W-1:HalfW];

  always_ff @(posedge clk) begin
    square_low_q   <= full ? long_low * long_low : short_low * short_low;
    square_cross_q <= full ? long_low * long_high : short_low * short_high;
    square_high_q  <= full ? long_high * long_high : short_high * short_high;
    scaled_q       <= WideW'(estimate_square_total) << estimate_log2;
    sum_q[1]       <= estimate_total;
    for (int step = 2; step <= StepWide; step++) sum_q[step] <= sum_q[step-1];
  end

  // T = sum^2
  logic [WideW-1:0] total_square_q;
  logic [WideW-1:0] scaled2_q;

  always_ff @(posedge clk) begin
    total_square_q <= (WideW'(square_high_q) << (2 * HalfW)) +
        (WideW'(square_cross_q) << (HalfW + 1)) + WideW'(square_low_q);
    scaled2_q <= scaled_q;
  end

  // D = 2^n * square sum - T, never negative
  logic [WideW-1:0] noise_q;
  logic [WideW-1:0] total_square3_q;

  always_ff @(posedge clk) begin
    noise_q <= scaled2_q - total_square_q;
    total_square3_q <= total_square_q;
  end

  // R = T - mu * D
  logic signed [SignalW-1:0] signal_q;
  logic noise_zero_q[StepWide+1:StepProduct];
  logic sum_zero_q[StepWide+1:StepProduct];

  always_ff @(posedge clk) begin
    signal_q <= SignalW'(total_square3_q) -
        (carry_q[StepWide].two_lobes ? SignalW'(noise_q) <<< 1 : SignalW'(noise_q));
    noise_zero_q[StepWide+1] <= noise_q == '0;
    sum_zero_q[StepWide+1] <= sum_q[StepWide] == '0;
    for (int step = StepWide + 2; step <= StepProduct; step++) begin
      noise_zero_q[step] <= noise_zero_q[step-1];
      sum_zero_q[step]   <= sum_zero_q[step-1];
    end
  end

  // logarithms of sum, D, R
  logic [LogW-1:0] log_sum;
  logic [LogW-1:0] log_noise;
  logic [LogW-1:0] log_signal;
  logic signal_positive_q[StepWide+2:StepProduct];

  rb_comb_log #(
      .VALUE_W(WideW),
      .LOG_W  (LogW)
  ) u_log_sum (
      .clk  (clk),
      .value(WideW'(estimate_total)),
      .log2 (log_sum)
  );

  rb_comb_log #(
      .VALUE_W(WideW),
      .LOG_W  (LogW)
  ) u_log_noise (
      .clk  (clk),
      .value(noise_q),
      .log2 (log_noise)
  );

  rb_comb_log #(
      .VALUE_W(WideW),
      .LOG_W  (LogW)
  ) u_log_signal (
      .clk  (clk),
      .value(signal_q[WideW-1:0]),
      .log2 (log_signal)
  );

  always_ff @(posedge clk) begin
    signal_positive_q[StepWide+2] <= signal_q > 0;
    for (int step = StepWide + 3; step <= StepProduct; step++) begin
      signal_positive_q[step] <= signal_positive_q[step-1];
    end
  end

  // log2(S) and log2(S * sum)
  logic [LogW-1:0] log_sum_q[StepLogSum:StepLogSignal];
  logic [LogW-1:0] log_noise_q[StepLogNoise:StepGauss];
  logic [LogW-1:0] half_signal;
  logic signed [RatioW-1:0] product_log_q;
  logic [LogW-1:0] distance_q;

  assign half_signal = log_signal >> 1;

  always_ff @(posedge clk) begin
    log_sum_q[StepLogSum] <= log_sum;
    for (int step = StepLogSum + 1; step <= StepLogSignal; step++) begin
      log_sum_q[step] <= log_sum_q[step-1];
    end
    log_noise_q[StepLogNoise] <= log_noise;
    for (int step = StepLogNoise + 1; step <= StepGauss; step++) begin
      log_noise_q[step] <= log_noise_q[step-1];
    end
    product_log_q <= RatioW'(half_signal) + RatioW'(log_sum_q[StepLogSignal]);
    distance_q <= log_sum_q[StepLogSignal] > half_signal ?
        log_sum_q[StepLogSignal] - half_signal : '0;
  end

  // Gaussian logarithm
  logic [GaussIndexW-1:0] gauss_index;
  logic [CN0_LOG_ENTRY_W-1:0] gauss_entry;
  logic [CN0_LOG_ENTRY_W-1:0] gauss_next;
  logic [GaussStepW-1:0] gauss_step;
  logic signed [CN0_LOG_ENTRY_W:0] gauss_slope;
  logic [CN0_LOG_ENTRY_W-1:0] gauss_base_q;
  logic signed [GaussProductW-1:0] gauss_product_q;
  logic signed [RatioW-1:0] product_log2_q;

  assign gauss_index = distance_q[CN0_LOG_FRAC_W-1+:GaussIndexW];
  assign gauss_step  = distance_q[GaussFracW+:GaussStepW];

  always_comb begin
    gauss_entry = '0;
    gauss_next  = '0;
    for (int position = 0; position < CN0_GAUSS_STEPS; position++) begin
      if (gauss_index == GaussIndexW'(position)) begin
        gauss_entry = CN0_GAUSS_TABLE[position];
        gauss_next  = CN0_GAUSS_TABLE[position+1];
      end
    end
    gauss_slope = signed'({1'b0, gauss_next}) - signed'({1'b0, gauss_entry});
  end

  always_ff @(posedge clk) begin
    if (distance_q >= GaussEnd) begin
      gauss_base_q    <= '0;
      gauss_product_q <= '0;
    end else begin
      gauss_base_q    <= gauss_entry;
      gauss_product_q <= GaussProductW'(gauss_slope) * signed'(GaussProductW'({1'b0, gauss_step}));
    end
    product_log2_q <= product_log_q;
  end

  // x = log2(rho) with 12 fraction bits, less the integration time
  logic signed [RatioW-1:0] ratio_q;

  always_ff @(posedge clk) begin
    ratio_q <= product_log2_q + RatioW'(gauss_base_q) + RatioW'(gauss_product_q >>> GaussStepW) -
        RatioW'(log_noise_q[StepGauss]) -
        (RatioW'(carry_q[StepGauss].ms_log2) << CN0_LOG_FRAC_W);
  end

  // decibels
  logic signed [ScaleW-1:0] scaled_ratio_q;

  always_ff @(posedge clk) begin
    scaled_ratio_q <= ScaleW'(ratio_q) * ScaleW'(DecibelScale);
  end

  // limits and special cases
  logic signed [ScaleW-1:0] decibel;
  logic [CN0_W-1:0] estimate_q;

  assign decibel = (scaled_ratio_q >>> DecibelShift) + MillisecondOffset;

  always_ff @(posedge clk) begin
    if (sum_zero_q[StepProduct] || !signal_positive_q[StepProduct]) estimate_q <= '0;
    else if (noise_zero_q[StepProduct]) estimate_q <= Cn0Max;
    else if (decibel < 0) estimate_q <= '0;
    else if (decibel > signed'(ScaleW'(Cn0Max))) estimate_q <= Cn0Max;
    else estimate_q <= decibel[CN0_W-1:0];
  end

  // code lock with hysteresis
  // verilator lint_off UNUSEDSIGNAL
  // the estimate's own settings are not needed at the last step
  carry_t last;
  // verilator lint_on UNUSEDSIGNAL
  logic [CN0_THRESHOLD_W-1:0] loss_threshold;
  logic [CN0_THRESHOLD_W-1:0] whole_db;
  logic lock_next;

  assign last = carry_q[Latency];
  assign loss_threshold = last.threshold > last.hysteresis ? last.threshold - last.hysteresis : '0;
  assign whole_db = estimate_q[CN0_W-1-:CN0_THRESHOLD_W];
  assign lock_next = last.lock ? whole_db >= loss_threshold : whole_db >= last.threshold;

  always_comb begin
    block = '{
        lock:
        last.close
        ?
        lock_next
        :
        last.lock
        && !(
        last.short_close && whole_db < loss_threshold
        ),
        estimate: last.close ? estimate_q : last.estimate,
        avg_log2: last.avg_log2,
        dumps: last.dumps,
        short_square_total: last.short_square_total,
        short_total: last.short_total,
        square_total: last.square_total,
        total: last.total
    };
    cn0 = block.estimate;
    code_lock = block.lock;
  end

endmodule
