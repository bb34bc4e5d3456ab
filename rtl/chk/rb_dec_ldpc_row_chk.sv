module rb_dec_ldpc_row_chk
  import rb_dec_pkg::*;
#(
    localparam int unsigned PositionWidth = $clog2(LDPC_DEGREE_MAX)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            entry_valid,
    input logic        [PositionWidth-1:0] entry_position,
    input logic                            read_done,
    input logic                            write_issue,
    input logic                            write_done,
    input logic                            extrinsic_busy,
    input logic        [              4:0] min1,
    input logic        [              4:0] min2,
    input logic                            update_valid,
    input logic signed [     LDPC_R_W-1:0] update_message
);

  // the largest message, from a magnitude of 31
  localparam int MessageMax = 24;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // row tracking
  logic                     reading_q;
  logic                     writing_q;
  logic [PositionWidth-1:0] next_position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      writing_q <= 1'b0;
      next_position_q <= '0;
    end else begin
      if (entry_valid) begin
        reading_q <= 1'b1;
        next_position_q <= entry_position + 1'b1;
      end
      if (read_done) begin
        reading_q <= 1'b0;
        writing_q <= 1'b1;
        next_position_q <= '0;
      end
      if (write_done) writing_q <= 1'b0;
    end
  end

  // entries of a row come in list order
  a_entry_order :
  assert property (entry_valid |-> entry_position == (reading_q ? next_position_q : '0));

  // the write pass starts only on a complete row and runs alone
  a_write_after_read :
  assert property (write_issue |-> writing_q);
  a_write_alone :
  assert property (write_issue |-> !entry_valid && !extrinsic_busy);
  a_read_not_writing :
  assert property (entry_valid |-> !writing_q);
  a_minimum_order :
  assert property (write_issue |-> min1 <= min2);
  a_message_range :
  assert property (update_valid |-> update_message <= LDPC_R_W'(MessageMax) &&
                   update_message >= -LDPC_R_W'(MessageMax));

endmodule
