module rb_dec_gf_normalize
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    localparam int unsigned SumWidth = GF_VALUE_W + 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  logic       [GF_SIZE-1:0][SumWidth-1:0] in_values,
    output logic                                   out_valid,
    output gf_vector_t                             out_vector
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = GF_SIZE / GroupSize;

  typedef logic [SumWidth-1:0] sum_t;

  function automatic sum_t smaller(sum_t a, sum_t b);
    return b < a ? b : a;
  endfunction

  function automatic logic [GF_VALUE_W-1:0] clamp(sum_t value);
    return value > SumWidth'(GF_VALUE_MAX) ? GF_VALUE_W'(GF_VALUE_MAX) : value[GF_VALUE_W-1:0];
  endfunction

  // three levels of the minimum tree over eight values
  function automatic sum_t group_min(logic [GroupSize-1:0][SumWidth-1:0] values);
    sum_t level1[4];
    sum_t level2[2];
    for (int pair = 0; pair < 4; pair++) begin
      level1[pair] = smaller(values[2*pair], values[2*pair+1]);
    end
    level2[0] = smaller(level1[0], level1[1]);
    level2[1] = smaller(level1[2], level1[3]);
    return smaller(level2[0], level2[1]);
  endfunction

  // group minimums
  logic                             group_valid_q;
  logic [GF_SIZE-1:0][SumWidth-1:0] group_values_q;
  logic [ Groups-1:0][SumWidth-1:0] group_min_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      group_values_q <= in_values;
      for (int group = 0; group < Groups; group++) begin
        group_min_q[group] <= group_min(in_values[group*GroupSize+:GroupSize]);
      end
    end
  end

  // vector minimum
  logic                             min_valid_q;
  logic [GF_SIZE-1:0][SumWidth-1:0] min_values_q;
  sum_t                             minimum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      min_valid_q <= 1'b0;
    end else begin
      min_valid_q <= group_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid_q) begin
      min_values_q <= group_values_q;
      minimum_q    <= group_min(group_min_q);
    end
  end

  // offset and clamp
  logic       out_valid_q;
  gf_vector_t out_vector_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= min_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (min_valid_q) begin
      for (int element = 0; element < GF_SIZE; element++) begin
        out_vector_q[element] <= clamp(min_values_q[element] - minimum_q);
      end
    end
  end

  assign out_valid  = out_valid_q;
  assign out_vector = out_vector_q;

endmodule
