module rb_dec_gf_row_chk
  import rb_dec_pkg::*;
#(
    localparam int unsigned PositionWidth = $clog2(GF_DEGREE_MAX)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     entry_valid,
    input logic                     entry_last,
    input logic [PositionWidth-1:0] entry_position,
    input logic                     check_in_valid,
    input logic                     check_in_last,
    input logic                     check_out_valid,
    input logic                     check_out_last,
    input logic                     message_write,
    input logic                     posterior_write,
    input logic                     row_done
);

  localparam int unsigned CountWidth = PositionWidth + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // row tracking
  logic                     reading_q;
  logic [PositionWidth-1:0] next_position_q;
  logic                     check_busy_q;
  logic                     answered_q;
  logic [   CountWidth-1:0] check_in_count_q;
  logic [   CountWidth-1:0] check_out_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      next_position_q <= '0;
      check_busy_q <= 1'b0;
      answered_q <= 1'b0;
      check_in_count_q <= '0;
      check_out_count_q <= '0;
    end else begin
      if (entry_valid) begin
        reading_q <= !entry_last;
        next_position_q <= entry_position + 1'b1;
      end
      if (check_in_valid) begin
        check_in_count_q <= check_in_count_q + 1'b1;
        if (check_in_last) check_busy_q <= 1'b1;
      end
      if (check_out_valid) begin
        check_out_count_q <= check_out_count_q + 1'b1;
        answered_q <= 1'b1;
        if (check_out_last) begin
          check_busy_q <= 1'b0;
          check_in_count_q <= '0;
          check_out_count_q <= '0;
        end
      end
      if (row_done) answered_q <= 1'b0;
    end
  end

  // entries of a row come in list order, at most eight
  a_entry_order :
  assert property (entry_valid |-> entry_position == (reading_q ? next_position_q : '0));
  a_entry_degree :
  assert property (entry_valid && &entry_position |-> entry_last);

  // the check unit takes one row at a time and gives one vector for each it took
  a_check_row_length :
  assert property (check_in_valid && check_in_count_q == CountWidth'(GF_DEGREE_MAX - 1) |->
                   check_in_last);
  a_check_one_row :
  assert property (check_in_valid |-> !check_busy_q && !answered_q);
  a_check_answer :
  assert property (check_out_valid |-> check_busy_q);
  a_check_answer_count :
  assert property (check_out_valid |-> check_out_count_q < check_in_count_q &&
                   check_out_last == (check_out_count_q + 1'b1 == check_in_count_q));

  // the write pass runs from the row's first answer to its end
  a_read_not_writing :
  assert property (entry_valid |-> !answered_q && !check_busy_q);
  a_posterior_write_in_row :
  assert property (posterior_write |-> answered_q);
  a_message_write_in_row :
  assert property (message_write |-> answered_q);
  a_row_done_answered :
  assert property (row_done |-> answered_q && !check_busy_q);

endmodule
