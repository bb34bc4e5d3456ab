module rb_comb_cordic
  import rb_pkg::*;
(
    input  logic                      clk,
    input  logic signed [       15:0] x_in,
    input  logic signed [       15:0] y_in,
    output logic signed [ANGLE_W-1:0] angle,
    output logic        [       16:0] magnitude
);

  localparam int Iterations = CORDIC_STEPS;
  localparam int Width = 20;
  localparam logic [15:0] GainInverse = 16'd39797;
  logic signed [Width-1:0] x_q[Iterations+1];
  logic signed [Width-1:0] y_q[Iterations+1];
  logic signed [ANGLE_W-1:0] z_q[Iterations+1];
  logic signed [ANGLE_W-1:0] angle_q;
  // verilator lint_off UNUSEDSIGNAL
  // the low product bits are the discarded fraction
  logic [34:0] product_q;
  // verilator lint_on UNUSEDSIGNAL

  // pre-rotation into the right half plane, two guard bits
  always_ff @(posedge clk) begin
    if (x_in < 0) begin
      x_q[0] <= -(Width'(x_in) <<< 2);
      y_q[0] <= -(Width'(y_in) <<< 2);
      z_q[0] <= 16'sh8000;
    end else begin
      x_q[0] <= Width'(x_in) <<< 2;
      y_q[0] <= Width'(y_in) <<< 2;
      z_q[0] <= '0;
    end
  end

  // vectoring iterations
  for (genvar index = 0; index < Iterations; index++) begin : g_iteration
    always_ff @(posedge clk) begin
      if (y_q[index] >= 0) begin
        x_q[index+1] <= x_q[index] + (y_q[index] >>> index);
        y_q[index+1] <= y_q[index] - (x_q[index] >>> index);
        z_q[index+1] <= z_q[index] + CORDIC_ATAN[index];
      end else begin
        x_q[index+1] <= x_q[index] - (y_q[index] >>> index);
        y_q[index+1] <= y_q[index] + (x_q[index] >>> index);
        z_q[index+1] <= z_q[index] - CORDIC_ATAN[index];
      end
    end
  end

  // gain compensation
  always_ff @(posedge clk) begin
    product_q <= 35'(unsigned'(x_q[Iterations])) * 35'(GainInverse);
    angle_q   <= z_q[Iterations];
  end

  assign angle = angle_q;
  assign magnitude = product_q[34:18];

endmodule
