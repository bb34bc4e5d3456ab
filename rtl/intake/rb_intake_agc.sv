module rb_intake_agc
  import rb_pkg::*;
  import rb_intake_pkg::*;
#(
    parameter int unsigned PATHS  = 1,
    parameter int unsigned PATH_W = 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear,
    input logic [PATHS-1:0]                   path_off,
    input logic [PATHS-1:0]                   enable,
    input logic [PATHS-1:0][AGC_WINDOW_W-1:0] window,
    input logic [PATHS-1:0][   AGC_BIN_W-1:0] high_bin,
    input logic [PATHS-1:0][ AGC_SHIFT_W-1:0] shift,
    input logic [PATHS-1:0][      GAIN_W-1:0] preset,
    input logic [PATHS-1:0][AGC_TARGET_W-1:0] target,

    input logic                  in_valid,
    input logic     [PATH_W-1:0] in_path,
    input csample_t              in_sample,

    output logic [PATHS-1:0][HIST_BINS-1:0][BIN_W-1:0] hist,
    output logic [PATHS-1:0][WINDOWS_W-1:0]            windows,
    output logic [PATHS-1:0][   GAIN_W-1:0]            gain
);

  localparam int unsigned IndexWidth = $clog2(HIST_BINS);
  localparam int unsigned ErrorWidth = BIN_W + 2;
  localparam int unsigned StepWidth = ErrorWidth + 1;

  logic [IndexWidth-1:0] index_i;
  logic [PATHS-1:0][HIST_BINS-1:0][BIN_W-1:0] bins_live;
  logic [PATHS-1:0][WINDOW_COUNT_W-1:0] count_live;
  logic [IndexWidth-1:0] index_q;

  // magnitude index: c for c >= 0, -1 - c below
  assign index_i = in_sample.i[SAMPLE_W-1] ? ~in_sample.i[IndexWidth-1:0] :
      in_sample.i[IndexWidth-1:0];
  assign index_q = in_sample.q[SAMPLE_W-1] ? ~in_sample.q[IndexWidth-1:0] :
      in_sample.q[IndexWidth-1:0];

  for (genvar p = 0; p < PATHS; p++) begin : g_path
    logic [HIST_BINS-1:0][BIN_W-1:0] bins_q;
    logic [HIST_BINS-1:0][BIN_W-1:0] bins_next;
    logic [HIST_BINS-1:0][BIN_W-1:0] snapshot_q;
    logic [BIN_W-1:0] high_q;
    logic [BIN_W-1:0] high_next;
    logic [WINDOW_COUNT_W-1:0] count_q;
    logic [WINDOW_COUNT_W-1:0] count_next;
    logic [WINDOW_COUNT_W-1:0] length;
    logic [WINDOWS_W-1:0] windows_q;
    logic [GAIN_W-1:0] gain_q;
    logic sample_here;
    logic close;
    logic signed [ErrorWidth-1:0] error;
    logic signed [ErrorWidth-1:0] half;
    logic signed [ErrorWidth-1:0] step;
    logic signed [StepWidth-1:0] gain_next;

    assign sample_here = in_valid && in_path == PATH_W'(p);

    // window
    assign length = WINDOW_COUNT_W'(1) << (WINDOW_MIN_LOG2 +
        (window[p] > 4'(WINDOW_MAX_STEP) ? WINDOW_MAX_STEP : 32'(window[p])));
    assign count_next = count_q + WINDOW_COUNT_W'(1);
    assign close = sample_here && count_next >= length;

    // bin update
    always_comb begin
      for (int b = 0; b < HIST_BINS; b++) begin
        bins_next[b] = bins_q[b] + BIN_W'(index_i == IndexWidth'(b)) +
            BIN_W'(index_q == IndexWidth'(b));
      end
    end

    assign high_next = high_q + BIN_W'(index_i >= high_bin[p]) + BIN_W'(index_q >= high_bin[p]);

    always_ff @(posedge clk) begin
      if (!rst_n || clear || close) begin
        bins_q  <= '0;
        high_q  <= '0;
        count_q <= '0;
      end else if (sample_here) begin
        bins_q  <= bins_next;
        high_q  <= high_next;
        count_q <= count_next;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        snapshot_q <= '0;
        windows_q  <= '0;
      end else if (close) begin
        snapshot_q <= bins_next;
        windows_q  <= windows_q + WINDOWS_W'(1);
      end
    end

    // control law: gain - rnd(high - target, shift), clamped
    assign error = ErrorWidth'(high_next) - ErrorWidth'(target[p]);
    assign half = shift[p] == '0 ? '0 : ErrorWidth'(1) <<< (shift[p] - AGC_SHIFT_W'(1));
    assign step = (error + half) >>> shift[p];
    assign gain_next = StepWidth'(gain_q) - StepWidth'(step);

    always_ff @(posedge clk) begin
      if (!rst_n || path_off[p]) begin
        gain_q <= GAIN_RESET;
      end else if (!enable[p]) begin
        gain_q <= preset[p];
      end else if (close) begin
        if (gain_next < 0) gain_q <= '0;
        else if (gain_next > StepWidth'(2 ** GAIN_W - 1)) gain_q <= '1;
        else gain_q <= GAIN_W'(gain_next);
      end
    end

    assign bins_live[p] = bins_q;
    assign count_live[p] = count_q;
    assign hist[p] = snapshot_q;
    assign windows[p] = windows_q;
    assign gain[p] = gain_q;
  end

endmodule
