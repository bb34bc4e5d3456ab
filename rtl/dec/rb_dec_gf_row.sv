module rb_dec_gf_row
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    localparam int unsigned PositionWidth = $clog2(GF_DEGREE_MAX)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // entries of the read pass with their posterior and message
    input  logic                           entry_valid,
    input  logic                           entry_last,
    input  logic       [PositionWidth-1:0] entry_position,
    input  logic       [     GF_COL_W-1:0] entry_column,
    input  logic       [      GF_BITS-1:0] entry_shift,
    input  logic       [   GF_ENTRY_W-1:0] entry_message,
    input  logic                           first_iteration,
    input  gf_vector_t                     posterior,
    input  gf_vector_t                     message,
    // updates of the write pass
    output logic                           message_write,
    output logic       [   GF_ENTRY_W-1:0] message_index,
    output gf_vector_t                     message_value,
    output logic                           posterior_write,
    output logic       [     GF_COL_W-1:0] posterior_column,
    output gf_vector_t                     posterior_value,
    output gf_elem_t                       posterior_hard,
    output logic                           row_done
);

  localparam int unsigned SumWidth = GF_VALUE_W + 1;
  localparam int unsigned NormalizeLatency = 3;
  localparam int unsigned PermuteLatency = 2;

  typedef logic [GF_SIZE-1:0][SumWidth-1:0] sum_vector_t;

  typedef struct packed {
    logic                     last;
    logic [PositionWidth-1:0] position;
  } side_t;

  // entry settings of the row, kept for the write pass
  logic [GF_COL_W-1:0]   row_column_q [GF_DEGREE_MAX];
  logic [GF_BITS-1:0]    row_shift_q  [GF_DEGREE_MAX];
  logic [GF_ENTRY_W-1:0] row_message_q[GF_DEGREE_MAX];

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      row_column_q[entry_position]  <= entry_column;
      row_shift_q[entry_position]   <= entry_shift;
      row_message_q[entry_position] <= entry_message;
    end
  end

  // T = P - R + 63 stays unsigned, and the offset drops out with the minimum
  function automatic logic [GF_VALUE_W-1:0] negated(logic [GF_VALUE_W-1:0] value);
    return GF_VALUE_W'(GF_VALUE_MAX) - value;
  endfunction

  logic        t_valid_q;
  side_t       t_side_q;
  sum_vector_t t_values_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_valid_q <= 1'b0;
    end else begin
      t_valid_q <= entry_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      t_side_q <= '{last: entry_last, position: entry_position};
      for (int element = 0; element < GF_SIZE; element++) begin
        t_values_q[element] <= SumWidth'(posterior[element]) +
            SumWidth'(negated(first_iteration ? '0 : message[element]));
      end
    end
  end

  // Q = min(T - t, 63)
  logic       q_valid;
  gf_vector_t q_vector;
  side_t      q_side_q [NormalizeLatency];

  rb_dec_gf_normalize u_extrinsic (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (t_valid_q),
      .in_values (t_values_q),
      .out_valid (q_valid),
      .out_vector(q_vector)
  );

  always_ff @(posedge clk) begin
    q_side_q[0] <= t_side_q;
    for (int stage = 1; stage < NormalizeLatency; stage++) begin
      q_side_q[stage] <= q_side_q[stage-1];
    end
  end

  // Q of the row, kept for the write pass
  gf_vector_t q_buffer_q[GF_DEGREE_MAX];
  side_t      q_side;

  assign q_side = q_side_q[NormalizeLatency-1];

  always_ff @(posedge clk) begin
    if (q_valid) begin
      q_buffer_q[q_side.position] <= q_vector;
    end
  end

  // U(y) = Q(x) for y = c x
  logic       u_valid;
  gf_vector_t u_vector;
  side_t      u_side_q [PermuteLatency];

  rb_dec_gf_permute #(
      .INVERSE(1'b0)
  ) u_forward (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (q_valid),
      .in_vector (q_vector),
      .in_shift  (row_shift_q[q_side.position]),
      .out_valid (u_valid),
      .out_vector(u_vector)
  );

  always_ff @(posedge clk) begin
    u_side_q[0] <= q_side;
    for (int stage = 1; stage < PermuteLatency; stage++) begin
      u_side_q[stage] <= u_side_q[stage-1];
    end
  end

  // min-max combination of the row
  logic                           v_valid;
  gf_vector_t                     v_vector;
  logic                           v_last;
  logic       [PositionWidth-1:0] v_position_q;

  rb_dec_gf_check u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (u_valid),
      .in_vector (u_vector),
      .in_last   (u_side_q[PermuteLatency-1].last),
      .out_valid (v_valid),
      .out_vector(v_vector),
      .out_last  (v_last)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v_position_q <= '0;
    end else if (v_valid) begin
      v_position_q <= v_last ? '0 : v_position_q + 1'b1;
    end
  end

  // R(x) = V(c x)
  logic       r_valid;
  gf_vector_t r_vector;
  side_t      r_side_q [PermuteLatency];
  side_t      r_side;

  rb_dec_gf_permute #(
      .INVERSE(1'b1)
  ) u_inverse (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (v_valid),
      .in_vector (v_vector),
      .in_shift  (row_shift_q[v_position_q]),
      .out_valid (r_valid),
      .out_vector(r_vector)
  );

  always_ff @(posedge clk) begin
    r_side_q[0] <= '{last: v_last, position: v_position_q};
    for (int stage = 1; stage < PermuteLatency; stage++) begin
      r_side_q[stage] <= r_side_q[stage-1];
    end
  end

  assign r_side        = r_side_q[PermuteLatency-1];
  assign message_write = r_valid;
  assign message_index = row_message_q[r_side.position];
  assign message_value = r_vector;

  // S = Q + R
  logic        s_valid_q;
  side_t       s_side_q;
  sum_vector_t s_values_q;
  gf_vector_t  s_extrinsic;

  assign s_extrinsic = q_buffer_q[r_side.position];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_valid_q <= 1'b0;
    end else begin
      s_valid_q <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      s_side_q <= r_side;
      for (int element = 0; element < GF_SIZE; element++) begin
        s_values_q[element] <= SumWidth'(s_extrinsic[element]) + SumWidth'(r_vector[element]);
      end
    end
  end

  // P = min(S - s, 63)
  logic       p_valid;
  gf_vector_t p_vector;
  side_t      p_side_q [NormalizeLatency];
  side_t      p_side;

  rb_dec_gf_normalize u_posterior (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (s_valid_q),
      .in_values (s_values_q),
      .out_valid (p_valid),
      .out_vector(p_vector)
  );

  always_ff @(posedge clk) begin
    p_side_q[0] <= s_side_q;
    for (int stage = 1; stage < NormalizeLatency; stage++) begin
      p_side_q[stage] <= p_side_q[stage-1];
    end
  end

  assign p_side = p_side_q[NormalizeLatency-1];

  // hard decision, the smallest element of cost 0
  gf_elem_t hard;

  always_comb begin
    hard = '0;
    for (int element = GF_SIZE - 1; element >= 0; element--) begin
      if (p_vector[element] == '0) hard = gf_elem_t'(element);
    end
  end

  assign posterior_write  = p_valid;
  assign posterior_column = row_column_q[p_side.position];
  assign posterior_value  = p_vector;
  assign posterior_hard   = hard;
  assign row_done         = p_valid && p_side.last;

endmodule
