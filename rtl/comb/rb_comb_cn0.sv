module rb_comb_cn0 (
    input  logic        clk,
    input  logic        restart,
    input  logic [15:0] envelope,
    input  logic [23:0] mean_prev,
    input  logic [31:0] variance_prev,
    input  logic [ 3:0] ms_log2,
    output logic [23:0] mean,
    output logic [31:0] variance,
    output logic [15:0] cn0
);

  // cycles from the inputs to each output
  localparam int VarianceIn = 3;
  localparam int LogIn = 6;

  function automatic logic signed [15:0] sat16(input logic signed [33:0] value);
    if (value > 34'sd32767) return 16'sd32767;
    if (value < -34'sd32768) return -16'sd32768;
    return value[15:0];
  endfunction

  function automatic logic [12:0] log_approx(input logic [31:0] value);
    int position = -1;
    logic [7:0] fraction;
    for (int index = 0; index < 32; index++) begin
      if (value[index]) position = index;
    end
    if (position < 0) return '0;
    fraction = 8'({value, 8'd0} >> position);
    return {5'(position), fraction};
  endfunction

  // operands waiting for their step
  logic restart_d_q[1:VarianceIn];
  logic [31:0] variance_prev_d_q[1:VarianceIn];
  logic [3:0] ms_log2_d_q[1:LogIn];
  logic [23:0] mean_d_q[2:4];

  always_ff @(posedge clk) begin
    restart_d_q[1] <= restart;
    variance_prev_d_q[1] <= variance_prev;
    for (int step = 2; step <= VarianceIn; step++) begin
      restart_d_q[step] <= restart_d_q[step-1];
      variance_prev_d_q[step] <= variance_prev_d_q[step-1];
    end
    ms_log2_d_q[1] <= ms_log2;
    for (int step = 2; step <= LogIn; step++) ms_log2_d_q[step] <= ms_log2_d_q[step-1];
    mean_d_q[2] <= mean;
    for (int step = 3; step <= 4; step++) mean_d_q[step] <= mean_d_q[step-1];
  end

  // mean filter difference
  logic signed [24:0] mean_diff_q;
  logic [23:0] mean_base_q;

  always_ff @(posedge clk) begin
    mean_base_q <= restart ? {envelope, 8'd0} : mean_prev;
    mean_diff_q <= restart ? '0 : $signed({1'b0, envelope, 8'd0}) - $signed({1'b0, mean_prev});
  end

  // mean update
  logic [23:0] mean_q;
  logic signed [15:0] deviation_q;

  always_ff @(posedge clk) begin
    mean_q <= 24'($signed({1'b0, mean_base_q}) + (mean_diff_q >>> 4));
    deviation_q <= sat16(34'(mean_diff_q >>> 4));
  end

  assign mean = mean_q;

  // square
  logic [31:0] deviation_square_q;

  always_ff @(posedge clk) begin
    deviation_square_q <= 32'(32'(deviation_q) * 32'(deviation_q));
  end

  // variance difference and update
  logic signed [32:0] variance_diff_q;
  logic [31:0] variance_base_q;
  logic [31:0] variance_q;
  logic [31:0] variance_old;

  assign variance_old = restart_d_q[VarianceIn] ? 32'd0 : variance_prev_d_q[VarianceIn];

  always_ff @(posedge clk) begin
    variance_base_q <= variance_old;
    variance_diff_q <= $signed({1'b0, deviation_square_q}) - $signed({1'b0, variance_old});
    variance_q <= 32'($signed({1'b0, variance_base_q}) + (variance_diff_q >>> 4));
  end

  assign variance = variance_q;

  // logarithms, ratio, decibels
  logic [12:0] log_mean_q;
  logic [12:0] log_variance_q;
  logic signed [16:0] log_ratio_q;
  logic signed [33:0] decibel_q;

  always_ff @(posedge clk) begin
    log_mean_q <= log_approx({8'd0, mean_d_q[4]});
    log_variance_q <= log_approx(variance_q);
    log_ratio_q <= 17'({log_mean_q, 1'b0}) - 17'(log_variance_q) -
        17'((9 + 32'(ms_log2_d_q[LogIn])) * 256);
    decibel_q <= 34'(log_ratio_q) * 34'sd49321;
  end

  // offset and limits
  logic [15:0] cn0_q;
  logic signed [33:0] cn0_wide;

  assign cn0_wide = (decibel_q >>> 14) + 34'sd7680;

  always_ff @(posedge clk) begin
    if (cn0_wide < 0) cn0_q <= '0;
    else if (cn0_wide > 34'sd65535) cn0_q <= 16'hffff;
    else cn0_q <= cn0_wide[15:0];
  end

  assign cn0 = cn0_q;

endmodule
