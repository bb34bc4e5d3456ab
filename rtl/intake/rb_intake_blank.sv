module rb_intake_blank
  import rb_intake_pkg::*;
#(
    parameter int unsigned PATHS  = 1,
    parameter int unsigned PATH_W = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    clear,
    input logic [PATHS-1:0]                        enable,
    input logic [PATHS-1:0][BLANK_THRESHOLD_W-1:0] threshold,
    input logic [PATHS-1:0][     BLANK_HOLD_W-1:0] hold,

    input logic                     in_valid,
    input logic        [PATH_W-1:0] in_path,
    input logic signed [WORK_W-1:0] in_i,
    input logic signed [WORK_W-1:0] in_q,

    output logic                     out_valid,
    output logic        [PATH_W-1:0] out_path,
    output logic signed [WORK_W-1:0] out_i,
    output logic signed [WORK_W-1:0] out_q,
    output logic                     out_blank,

    output logic [PATHS-1:0][BLANKED_W-1:0] blanked
);

  localparam int unsigned MetricWidth = WORK_W + 1;

  logic [BLANK_HOLD_W-1:0] hold_q[PATHS];
  logic [PATHS-1:0][BLANK_HOLD_W-1:0] hold_live;
  logic [BLANKED_W-1:0] blanked_q[PATHS];
  logic [WORK_W-1:0] magnitude_i;
  logic [WORK_W-1:0] magnitude_q;
  logic [MetricWidth-1:0] metric;
  logic path_enable;
  logic [BLANK_THRESHOLD_W-1:0] path_threshold;
  logic [BLANK_HOLD_W-1:0] path_count;
  logic exceed;
  logic blank;

  // path select
  always_comb begin
    path_enable = 1'b0;
    path_threshold = '0;
    path_count = '0;
    for (int p = 0; p < PATHS; p++) begin
      if (in_path == PATH_W'(p)) begin
        path_enable = enable[p];
        path_threshold = threshold[p];
        path_count = hold_q[p];
      end
    end
  end

  // magnitude test
  assign magnitude_i = in_i < 0 ? WORK_W'(-in_i) : WORK_W'(in_i);
  assign magnitude_q = in_q < 0 ? WORK_W'(-in_q) : WORK_W'(in_q);
  assign metric = MetricWidth'(magnitude_i) + MetricWidth'(magnitude_q);
  assign exceed = metric > MetricWidth'(path_threshold);
  assign blank = in_valid && path_enable && (exceed || path_count != '0);

  // hold counts and blank counts
  for (genvar p = 0; p < PATHS; p++) begin : g_path
    logic sample_here;
    assign sample_here = in_valid && in_path == PATH_W'(p);

    always_ff @(posedge clk) begin
      if (!rst_n || clear || !enable[p]) begin
        hold_q[p] <= '0;
      end else if (sample_here && exceed) begin
        hold_q[p] <= hold[p];
      end else if (sample_here && hold_q[p] != '0) begin
        hold_q[p] <= hold_q[p] - BLANK_HOLD_W'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        blanked_q[p] <= '0;
      end else if (sample_here && blank) begin
        blanked_q[p] <= blanked_q[p] + BLANKED_W'(1);
      end
    end

    assign blanked[p]   = blanked_q[p];
    assign hold_live[p] = hold_q[p];
  end

  // blanked samples leave as zero
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_path  <= in_path;
      out_i     <= blank ? '0 : in_i;
      out_q     <= blank ? '0 : in_q;
      out_blank <= blank;
    end
  end

endmodule
