module rb_dec_ldpc_row
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    localparam int unsigned PositionWidth = $clog2(LDPC_DEGREE_MAX)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // entries of the read pass
    input  logic                            entry_valid,
    input  logic                            entry_last,
    input  logic        [   LDPC_COL_W-1:0] entry_column,
    input  logic        [PositionWidth-1:0] entry_position,
    input  logic signed [     LDPC_R_W-1:0] entry_message,
    input  logic        [     LDPC_L_W-1:0] posterior,
    output logic                            read_done,
    // write pass
    input  logic                            write_issue,
    output logic                            write_done,
    output logic                            update_valid,
    output logic        [   LDPC_COL_W-1:0] update_column,
    output logic        [     LDPC_L_W-1:0] update_value,
    output logic signed [     LDPC_R_W-1:0] update_message
);

  localparam int unsigned MagnitudeWidth = 5;
  localparam int unsigned MagnitudeMax = 31;
  localparam logic signed [LDPC_L_W:0] PosteriorMax = 127;

  function automatic logic [LDPC_L_W-1:0] saturate(input logic signed [LDPC_L_W:0] value);
    if (value > PosteriorMax) return LDPC_L_W'(PosteriorMax);
    if (value < -PosteriorMax) return LDPC_L_W'(-PosteriorMax);
    return value[LDPC_L_W-1:0];
  endfunction

  // extrinsic value
  logic                            c_valid_q;
  logic                            c_last_q;
  logic        [   LDPC_COL_W-1:0] c_column_q;
  logic        [PositionWidth-1:0] c_position_q;
  logic signed [     LDPC_L_W-1:0] c_value_q;
  logic signed [       LDPC_L_W:0] c_difference;

  assign c_difference = $signed(posterior) - (LDPC_L_W + 1)'(entry_message);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= entry_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid) begin
      c_last_q     <= entry_last;
      c_column_q   <= entry_column;
      c_position_q <= entry_position;
      c_value_q    <= saturate(c_difference);
    end
  end

  // row buffer for the write pass
  logic signed [  LDPC_L_W-1:0] row_value_q [LDPC_DEGREE_MAX];
  logic        [LDPC_COL_W-1:0] row_column_q[LDPC_DEGREE_MAX];

  always_ff @(posedge clk) begin
    if (c_valid_q) begin
      row_value_q[c_position_q]  <= c_value_q;
      row_column_q[c_position_q] <= c_column_q;
    end
  end

  // magnitude and sign
  logic                      d_valid_q;
  logic                      d_last_q;
  logic [ PositionWidth-1:0] d_position_q;
  logic [MagnitudeWidth-1:0] d_magnitude_q;
  logic                      d_sign_q;
  logic [      LDPC_L_W-1:0] c_absolute;

  assign c_absolute = c_value_q[LDPC_L_W-1] ? -c_value_q : c_value_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid_q) begin
      d_last_q <= c_last_q;
      d_position_q <= c_position_q;
      d_magnitude_q <= c_absolute > LDPC_L_W'(MagnitudeMax) ? MagnitudeWidth'(MagnitudeMax) :
          c_absolute[MagnitudeWidth-1:0];
      d_sign_q <= c_value_q[LDPC_L_W-1];
    end
  end

  // two smallest magnitudes and sign parity of the row
  logic [MagnitudeWidth-1:0] min1_q;
  logic [MagnitudeWidth-1:0] min2_q;
  logic [ PositionWidth-1:0] min1_position_q;
  logic                      parity_q;
  logic [ PositionWidth-1:0] degree_end_q;

  assign read_done = d_valid_q && d_last_q;

  always_ff @(posedge clk) begin
    if (d_valid_q) begin
      if (d_position_q == '0) begin
        min1_q          <= d_magnitude_q;
        min2_q          <= MagnitudeWidth'(MagnitudeMax);
        min1_position_q <= '0;
        parity_q        <= d_sign_q;
      end else begin
        if (d_magnitude_q < min1_q) begin
          min1_q          <= d_magnitude_q;
          min2_q          <= min1_q;
          min1_position_q <= d_position_q;
        end else if (d_magnitude_q < min2_q) begin
          min2_q <= d_magnitude_q;
        end
        parity_q <= parity_q ^ d_sign_q;
      end
      if (d_last_q) begin
        degree_end_q <= d_position_q;
      end
    end
  end

  // message and posterior of each entry
  logic        [ PositionWidth-1:0] write_position_q;
  logic        [MagnitudeWidth-1:0] write_min;
  logic        [MagnitudeWidth-1:0] write_scaled;
  logic signed [      LDPC_L_W-1:0] write_value;
  logic signed [      LDPC_R_W-1:0] write_message;
  logic                             write_sign;
  logic                             w_valid_q;
  logic signed [      LDPC_L_W-1:0] w_value_q;
  logic signed [      LDPC_R_W-1:0] w_message_q;
  logic        [    LDPC_COL_W-1:0] w_column_q;
  logic signed [        LDPC_L_W:0] w_sum;

  assign write_done = write_issue && write_position_q == degree_end_q;
  assign write_value = row_value_q[write_position_q];
  assign write_min = write_position_q == min1_position_q ? min2_q : min1_q;
  assign write_scaled = write_min - (write_min >> 2);
  assign write_sign = parity_q ^ write_value[LDPC_L_W-1];
  assign write_message = write_sign ? -$signed(
      {1'b0, write_scaled}
  ) : $signed(
      {1'b0, write_scaled}
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_position_q <= '0;
    end else if (read_done) begin
      write_position_q <= '0;
    end else if (write_issue) begin
      write_position_q <= write_position_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= write_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (write_issue) begin
      w_value_q   <= write_value;
      w_message_q <= write_message;
      w_column_q  <= row_column_q[write_position_q];
    end
  end

  assign w_sum = w_value_q + (LDPC_L_W + 1)'(w_message_q);

  assign update_valid = w_valid_q;
  assign update_column = w_column_q;
  assign update_value = saturate(w_sum);
  assign update_message = w_message_q;

endmodule
