module rb_code_rem
  import rb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [CHIP_IDX_W-1:0] dividend,
    input  logic [CHIP_IDX_W-1:0] divisor,
    output logic                  done,
    output logic [CHIP_IDX_W-1:0] remainder
);

  localparam int CountWidth = $clog2(CHIP_IDX_W + 1);

  logic [CountWidth-1:0] count_q;
  logic [CHIP_IDX_W-1:0] dividend_q;
  logic [CHIP_IDX_W-1:0] divisor_q;
  logic [CHIP_IDX_W-1:0] remainder_q;
  logic                  done_q;
  logic [  CHIP_IDX_W:0] partial;
  logic [  CHIP_IDX_W:0] trial;

  // one restoring step a cycle
  assign partial = {remainder_q, dividend_q[CHIP_IDX_W-1]};
  assign trial   = partial - {1'b0, divisor_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      done_q  <= 1'b0;
    end else if (start) begin
      count_q <= CountWidth'(CHIP_IDX_W);
      done_q  <= 1'b0;
    end else if (count_q != '0) begin
      count_q <= count_q - CountWidth'(1);
      done_q  <= count_q == CountWidth'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      dividend_q  <= dividend;
      divisor_q   <= divisor;
      remainder_q <= '0;
    end else if (count_q != '0) begin
      dividend_q  <= dividend_q << 1;
      remainder_q <= trial[CHIP_IDX_W] ? partial[CHIP_IDX_W-1:0] : trial[CHIP_IDX_W-1:0];
    end
  end

  assign done      = done_q;
  assign remainder = remainder_q;

endmodule
