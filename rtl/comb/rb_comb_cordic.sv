module rb_comb_cordic
  import rb_pkg::*;
(
    input  logic                            clk,
    input  logic signed [COMB_SCALED_W-1:0] x_in,
    input  logic signed [COMB_SCALED_W-1:0] y_in,
    output logic signed [      ANGLE_W-1:0] angle
);

  localparam int Iterations = CORDIC_STEPS;
  localparam int GuardBits = 2;
  localparam int Width = COMB_SCALED_W + 2 * GuardBits;
  localparam logic signed [ANGLE_W-1:0] HalfCycle = {1'b1, {(ANGLE_W - 1) {1'b0}}};

  logic signed [Width-1:0] x_q[Iterations];
  logic signed [Width-1:0] y_q[Iterations];
  logic signed [ANGLE_W-1:0] z_q[Iterations+1];
  logic signed [ANGLE_W-1:0] angle_q;

  // pre-rotation
  always_ff @(posedge clk) begin
    if (x_in < 0) begin
      x_q[0] <= -(Width'(x_in) <<< GuardBits);
      y_q[0] <= -(Width'(y_in) <<< GuardBits);
      z_q[0] <= HalfCycle;
    end else begin
      x_q[0] <= Width'(x_in) <<< GuardBits;
      y_q[0] <= Width'(y_in) <<< GuardBits;
      z_q[0] <= '0;
    end
  end

  // vectoring iterations
  for (genvar index = 0; index < Iterations; index++) begin : g_iteration
    always_ff @(posedge clk) begin
      if (y_q[index] >= 0) z_q[index+1] <= z_q[index] + CORDIC_ATAN[index];
      else z_q[index+1] <= z_q[index] - CORDIC_ATAN[index];
    end

    if (index < Iterations - 1) begin : g_vector
      always_ff @(posedge clk) begin
        if (y_q[index] >= 0) begin
          x_q[index+1] <= x_q[index] + (y_q[index] >>> index);
          y_q[index+1] <= y_q[index] - (x_q[index] >>> index);
        end else begin
          x_q[index+1] <= x_q[index] - (y_q[index] >>> index);
          y_q[index+1] <= y_q[index] + (x_q[index] >>> index);
        end
      end
    end
  end

  // the output register keeps the angle in step with the other groups
  always_ff @(posedge clk) angle_q <= z_q[Iterations];

  assign angle = angle_q;

endmodule
