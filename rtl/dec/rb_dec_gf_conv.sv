module rb_dec_gf_conv
  import rb_pkg::*;
  import rb_dec_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       load_x,
    input  logic       load_y,
    input  gf_vector_t operand,
    input  logic       chain,
    input  logic       start,
    output logic       done,
    output gf_vector_t result
);

  localparam gf_elem_t StepLast = gf_elem_t'(GF_ORDER);

  typedef logic [GF_VALUE_W-1:0] gf_value_t;

  function automatic gf_elem_t gray(input gf_elem_t index);
    return index ^ (index >> 1);
  endfunction

  // walk over a in gray order, with the bit that changes after each step decoded a step early
  // to keep the increment off the exchange selects
  localparam gf_elem_t FlipFirst = gf_elem_t'(1);

  logic     issue_q;
  logic     issue_first_q;
  logic     issue_last;
  gf_elem_t step_q;
  gf_elem_t step_next;
  gf_elem_t flip_q;
  gf_elem_t element_next;

  assign issue_last = issue_q && step_q == StepLast;
  assign step_next = step_q + 1'b1;
  assign element_next = gray(step_q) ^ flip_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      issue_first_q <= 1'b0;
      step_q <= '0;
      flip_q <= '0;
    end else if (start) begin
      issue_q <= 1'b1;
      issue_first_q <= 1'b1;
      step_q <= '0;
      flip_q <= FlipFirst;
    end else begin
      if (issue_last) issue_q <= 1'b0;
      issue_first_q <= 1'b0;
      if (issue_q) begin
        step_q <= step_next;
        flip_q <= gray(step_next) ^ gray(step_next + 1'b1);
      end
    end
  end

  // X operand and its broadcast element
  gf_vector_t x_q;
  gf_value_t  x_value_q;

  always_ff @(posedge clk) begin
    if (load_x) x_q <= operand;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      x_value_q <= x_q[0];
    end else if (issue_q) begin
      x_value_q <= x_q[element_next];
    end
  end

  // Y operand, lane c holding Y(a xor c), one exchange stage a step
  gf_vector_t y_q;
  gf_vector_t y_swapped;

  always_comb begin
    for (int lane = 0; lane < GF_SIZE; lane++) begin
      y_swapped[lane] = '0;
      for (int bit_index = 0; bit_index < GF_BITS; bit_index++) begin
        y_swapped[lane] |= {GF_VALUE_W{flip_q[bit_index]}} & y_q[lane^(1<<bit_index)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_y) begin
      y_q <= operand;
    end else if (chain) begin
      y_q <= result;
    end else if (issue_q) begin
      y_q <= y_swapped;
    end
  end

  // largest of the pair
  logic       pair_valid_q;
  logic       pair_first_q;
  logic       pair_last_q;
  gf_vector_t pair_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
      pair_first_q <= 1'b0;
      pair_last_q  <= 1'b0;
    end else begin
      pair_valid_q <= issue_q;
      pair_first_q <= issue_q && issue_first_q;
      pair_last_q  <= issue_last;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      for (int lane = 0; lane < GF_SIZE; lane++) begin
        pair_q[lane] <= y_q[lane] > x_value_q ? y_q[lane] : x_value_q;
      end
    end
  end

  // running smallest
  gf_vector_t minimum_q;
  logic       done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= pair_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_q) begin
      for (int lane = 0; lane < GF_SIZE; lane++) begin
        if (pair_first_q || pair_q[lane] < minimum_q[lane]) minimum_q[lane] <= pair_q[lane];
      end
    end
  end

  assign done   = done_q;
  assign result = minimum_q;

endmodule
