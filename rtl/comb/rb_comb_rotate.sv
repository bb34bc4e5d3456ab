module rb_comb_rotate
  import rb_pkg::*;
(
    input  logic                            clk,
    input  logic signed [COMB_SCALED_W-1:0] x_in,
    input  logic signed [COMB_SCALED_W-1:0] y_in,
    input  logic signed [      ANGLE_W-1:0] angle_in,
    output logic signed [COMB_SCALED_W-1:0] x_out,
    output logic signed [COMB_SCALED_W-1:0] y_out
);

  localparam int Iterations = CORDIC_STEPS;
  localparam int GuardBits = 2;
  localparam int Width = COMB_SCALED_W + 2 * GuardBits;
  localparam int GainW = 17;
  localparam int ProductW = Width + GainW;
  // 2^16 over the gain of 16 iterations, with the two guard bits it leaves 18 fraction bits
  localparam logic signed [GainW-1:0] GainInverse = GainW'(39797);
  localparam int GainShift = 18;
  localparam logic signed [ANGLE_W-1:0] Quarter = ANGLE_W'(1) <<< (ANGLE_W - 2);
  localparam logic signed [ANGLE_W-1:0] Half = ANGLE_W'(1) <<< (ANGLE_W - 1);
  logic signed [Width-1:0] x_q[Iterations+1];
  logic signed [Width-1:0] y_q[Iterations+1];
  logic signed [ANGLE_W-1:0] z_q[Iterations+1];
  // verilator lint_off UNUSEDSIGNAL
  // the low product bits are the discarded fraction, the high bits only sign
  logic signed [ProductW-1:0] x_product_q;
  logic signed [ProductW-1:0] y_product_q;
  // verilator lint_on UNUSEDSIGNAL

  // half-cycle pre-rotation
  always_ff @(posedge clk) begin
    if (angle_in >= Quarter || angle_in < -Quarter) begin
      x_q[0] <= -(Width'(x_in) <<< GuardBits);
      y_q[0] <= -(Width'(y_in) <<< GuardBits);
      z_q[0] <= angle_in - Half;
    end else begin
      x_q[0] <= Width'(x_in) <<< GuardBits;
      y_q[0] <= Width'(y_in) <<< GuardBits;
      z_q[0] <= angle_in;
    end
  end

  // rotation iterations
  for (genvar index = 0; index < Iterations; index++) begin : g_iteration
    always_ff @(posedge clk) begin
      if (z_q[index] >= 0) begin
        x_q[index+1] <= x_q[index] - (y_q[index] >>> index);
        y_q[index+1] <= y_q[index] + (x_q[index] >>> index);
        z_q[index+1] <= z_q[index] - CORDIC_ATAN[index];
      end else begin
        x_q[index+1] <= x_q[index] + (y_q[index] >>> index);
        y_q[index+1] <= y_q[index] - (x_q[index] >>> index);
        z_q[index+1] <= z_q[index] + CORDIC_ATAN[index];
      end
    end
  end

  // gain compensation
  always_ff @(posedge clk) begin
    x_product_q <= ProductW'(x_q[Iterations]) * ProductW'(GainInverse);
    y_product_q <= ProductW'(y_q[Iterations]) * ProductW'(GainInverse);
  end

  assign x_out = x_product_q[GainShift+:COMB_SCALED_W];
  assign y_out = y_product_q[GainShift+:COMB_SCALED_W];

endmodule
