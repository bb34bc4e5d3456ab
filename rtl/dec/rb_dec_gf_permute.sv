module rb_dec_gf_permute
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    parameter bit INVERSE = 1'b0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  gf_vector_t               in_vector,
    input  logic       [GF_BITS-1:0] in_shift,
    output logic                     out_valid,
    output gf_vector_t               out_vector
);

  localparam int unsigned Stages = GF_BITS;
  localparam int unsigned FirstStages = Stages / 2;

  typedef logic [GF_ORDER-1:0][GF_VALUE_W-1:0] log_vector_t;
  typedef logic [GF_ORDER-1:0][GF_BITS-1:0] exp_table_t;

  function automatic exp_table_t build_exp_table();
    exp_table_t table_value;
    gf_elem_t   power;
    power = gf_elem_t'(1);
    for (int k = 0; k < GF_ORDER; k++) begin
      table_value[k] = power;
      power = gf_mul(power, gf_elem_t'(2));
    end
    return table_value;
  endfunction

  localparam exp_table_t ExpTable = build_exp_table();

  // one stage rotates by 2^stage positions, the product by a^(2^stage) or its inverse
  function automatic log_vector_t rotate(log_vector_t values, int unsigned stage);
    log_vector_t rotated;
    int unsigned step;
    int unsigned source;
    step = (1 << stage) % GF_ORDER;
    for (int unsigned k = 0; k < GF_ORDER; k++) begin
      source = INVERSE ? (k + step) % GF_ORDER : (k + GF_ORDER - step) % GF_ORDER;
      rotated[k] = values[source];
    end
    return rotated;
  endfunction

  function automatic log_vector_t rotate_stages(log_vector_t values, logic [GF_BITS-1:0] shift,
                                                int unsigned first, int unsigned count);
    log_vector_t rotated;
    rotated = values;
    for (int unsigned stage = first; stage < first + count; stage++) begin
      if (shift[stage]) rotated = rotate(rotated, stage);
    end
    return rotated;
  endfunction

  // binary to log order
  log_vector_t in_log;

  always_comb begin
    for (int k = 0; k < GF_ORDER; k++) begin
      in_log[k] = in_vector[ExpTable[k]];
    end
  end

  // low shift bits
  logic                                half_valid_q;
  log_vector_t                         half_log_q;
  logic        [       GF_VALUE_W-1:0] half_zero_q;
  logic        [GF_BITS-1:FirstStages] half_shift_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_valid_q <= 1'b0;
    end else begin
      half_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      half_log_q   <= rotate_stages(in_log, in_shift, 0, FirstStages);
      half_zero_q  <= in_vector[0];
      half_shift_q <= in_shift[GF_BITS-1:FirstStages];
    end
  end

  // high shift bits
  logic                         out_valid_q;
  log_vector_t                  out_log_q;
  logic        [GF_VALUE_W-1:0] out_zero_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= half_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (half_valid_q) begin
      out_log_q <= rotate_stages(
          half_log_q, {half_shift_q, FirstStages'(0)}, FirstStages, Stages - FirstStages
      );
      out_zero_q <= half_zero_q;
    end
  end

  // log to binary order
  always_comb begin
    out_vector[0] = out_zero_q;
    for (int k = 0; k < GF_ORDER; k++) begin
      out_vector[ExpTable[k]] = out_log_q[k];
    end
  end

  assign out_valid = out_valid_q;

endmodule
