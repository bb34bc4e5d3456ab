module rb_dec_gf_check_chk
  import rb_dec_pkg::*;
#(
    localparam int unsigned PositionWidth = $clog2(GF_DEGREE_MAX)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid,
    input logic                           in_last,
    input logic       [PositionWidth-1:0] position,
    input logic                           row_end,
    input logic                           out_valid,
    input gf_vector_t                     out_vector,
    input logic                           out_last,
    input logic                           tick_last,
    input logic                           forward_done,
    input logic                           backward_done,
    input logic                           input_write,
    input logic                           input_read,
    input logic                           output_write,
    input logic                           output_read,
    input logic                           backward_write,
    input logic                           backward_read
);

  // nine passes of 66 cycles for eight entries, then the outputs
  localparam int unsigned RowCyclesMax = 9 * (GF_SIZE + 2) + 2 * GF_DEGREE_MAX;
  localparam logic [PositionWidth-1:0] PositionLast = PositionWidth'(GF_DEGREE_MAX - 1);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // row tracking
  logic                   busy_q;
  logic [PositionWidth:0] entries_q;
  logic [PositionWidth:0] outputs_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      entries_q <= '0;
      outputs_q <= '0;
    end else begin
      if (row_end) begin
        busy_q <= 1'b1;
        entries_q <= {1'b0, position} + 1'b1;
        outputs_q <= '0;
      end
      if (out_valid) outputs_q <= outputs_q + 1'b1;
      if (out_last) busy_q <= 1'b0;
    end
  end

  // input rules
  a_no_row_before_output :
  assert property (in_valid |-> !busy_q);
  a_row_cut_at_limit :
  assert property (in_valid && position == PositionLast |-> in_last);

  // one output an entry, in consecutive cycles, within the row bound
  a_output_in_row :
  assert property (out_valid |-> busy_q);
  a_output_consecutive :
  assert property (rst_n && out_valid && !out_last |=> out_valid);
  a_output_count :
  assert property (out_last |-> out_valid && outputs_q + 1'b1 == entries_q);
  a_output_known :
  assert property (out_valid |-> !$isunknown(out_vector));
  a_row_progress :
  assert property (rst_n && row_end |-> ##[1:RowCyclesMax] out_last);

  // the pass schedule matches the convolution pipeline
  a_forward_on_schedule :
  assert property (tick_last == forward_done);
  a_backward_with_forward :
  assert property (backward_done |-> forward_done);

  // one access a bank and cycle
  a_input_bank_port :
  assert property (!(input_write && input_read));
  a_output_bank_port :
  assert property (!(output_write && output_read));
  a_backward_bank_port :
  assert property (!(backward_write && backward_read));
  a_one_read :
  assert property ($onehot0({input_read, output_read, backward_read}));

endmodule
