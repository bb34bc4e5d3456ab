module rb_comb_div
  import rb_pkg::*;
(
    input  logic                          clk,
    input  logic signed [ COMB_NUM_W-1:0] numerator,
    input  logic        [COMB_PAIR_W-1:0] denominator,
    output logic signed [     DISC_W-1:0] quotient
);

  localparam int Bits = DISC_W - 1;
  localparam int Width = COMB_NUM_W;
  localparam logic signed [DISC_W-1:0] FullScale = (DISC_W'(1) <<< Bits) - 1;

  logic [Width-1:0] magnitude_q;
  logic [Width-1:0] divisor_q[Bits+2];
  logic [Width-1:0] remainder_q[Bits+2];
  logic [Bits-1:0] bits_q[Bits+2];
  logic negative_q[Bits+2];
  logic zero_q[Bits+2];
  logic saturate_q[Bits+2];
  logic signed [DISC_W-1:0] quotient_q;

  // magnitude and sign
  always_ff @(posedge clk) begin
    magnitude_q   <= numerator < 0 ? Width'(-numerator) : Width'(numerator);
    divisor_q[0]  <= Width'(denominator);
    negative_q[0] <= numerator < 0;
    zero_q[0]     <= denominator == '0;
  end

  // quotients of one or more saturate
  always_ff @(posedge clk) begin
    saturate_q[1]  <= magnitude_q >= divisor_q[0];
    remainder_q[1] <= magnitude_q;
    divisor_q[1]   <= divisor_q[0];
    negative_q[1]  <= negative_q[0];
    zero_q[1]      <= zero_q[0];
    bits_q[1]      <= '0;
  end

  // restoring iterations
  for (genvar index = 1; index <= Bits; index++) begin : g_iteration
    logic [Width:0] doubled;
    logic [Width:0] difference;

    assign doubled = {remainder_q[index], 1'b0};
    assign difference = doubled - {1'b0, divisor_q[index]};

    always_ff @(posedge clk) begin
      if (!difference[Width]) begin
        remainder_q[index+1] <= difference[Width-1:0];
        bits_q[index+1]      <= {bits_q[index][Bits-2:0], 1'b1};
      end else begin
        remainder_q[index+1] <= doubled[Width-1:0];
        bits_q[index+1]      <= {bits_q[index][Bits-2:0], 1'b0};
      end
      divisor_q[index+1]  <= divisor_q[index];
      negative_q[index+1] <= negative_q[index];
      zero_q[index+1]     <= zero_q[index];
      saturate_q[index+1] <= saturate_q[index];
    end
  end

  // sign and limits
  always_ff @(posedge clk) begin
    if (zero_q[Bits+1]) begin
      quotient_q <= '0;
    end else if (saturate_q[Bits+1]) begin
      quotient_q <= negative_q[Bits+1] ? -FullScale : FullScale;
    end else begin
      quotient_q <= negative_q[Bits+1] ? -$signed({1'b0, bits_q[Bits+1]}) :
          $signed({1'b0, bits_q[Bits+1]});
    end
  end

  assign quotient = quotient_q;

endmodule
