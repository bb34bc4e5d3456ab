module rb_lib_afifo_chk #(
    parameter int WIDTH      = 32,
    parameter int DEPTH_LOG2 = 3
) (
    input logic                wclk,
    input logic                wrst_n,
    input logic                w_valid,
    input logic                w_ready,
    input logic                rclk,
    input logic                rrst_n,
    input logic                r_valid,
    input logic                r_ready,
    input logic [   WIDTH-1:0] r_data,
    input logic                write_open,
    input logic                write_clear,
    input logic                write_full,
    input logic [DEPTH_LOG2:0] write_bin_q,
    input logic [DEPTH_LOG2:0] write_gray_q,
    input logic [DEPTH_LOG2:0] read_gray_sync,
    input logic                read_open,
    input logic                read_clear,
    input logic                read_empty,
    input logic [DEPTH_LOG2:0] read_bin_q,
    input logic [DEPTH_LOG2:0] read_gray_q,
    input logic [DEPTH_LOG2:0] write_gray_sync
);

  localparam int PointerWidth = DEPTH_LOG2 + 1;
  localparam logic [PointerWidth-1:0] Depth = PointerWidth'(1) << DEPTH_LOG2;

  function automatic logic [PointerWidth-1:0] gray_to_bin(input logic [PointerWidth-1:0] gray);
    logic [PointerWidth-1:0] bin;
    bin[PointerWidth-1] = gray[PointerWidth-1];
    for (int index = PointerWidth - 2; index >= 0; index--) begin
      bin[index] = bin[index+1] ^ gray[index];
    end
    return bin;
  endfunction

  // pointers are arbitrary until the first clear step
  bit write_settled;
  bit read_settled;

  initial begin
    write_settled = 1'b0;
    read_settled  = 1'b0;
  end

  always @(posedge wclk) if (write_clear) write_settled <= 1'b1;
  always @(posedge rclk) if (read_clear) read_settled <= 1'b1;

  // ports closed in reset and outside run
  a_write_closed_in_reset :
  assert property (@(posedge wclk) !wrst_n |-> !w_ready);

  a_read_closed_in_reset :
  assert property (@(posedge rclk) !rrst_n |-> !r_valid);

  a_write_ready_needs_open :
  assert property (@(posedge wclk) w_ready |-> write_open);

  a_read_valid_needs_open :
  assert property (@(posedge rclk) r_valid |-> read_open);

  // no write when full, no read when empty
  a_no_write_when_full :
  assert property (@(posedge wclk) w_valid && w_ready |-> !write_full);

  a_no_read_when_empty :
  assert property (@(posedge rclk) r_valid |-> !read_empty);

  a_fill_in_range :
  assert property (@(posedge wclk) write_open && read_settled |->
      PointerWidth'(write_bin_q - gray_to_bin(
      read_gray_sync
  )) <= Depth);

  a_read_behind_write :
  assert property (@(posedge rclk) read_open && write_settled |-> PointerWidth'(gray_to_bin(
      write_gray_sync
  ) - read_bin_q) <= Depth);

  // gray pointers step by one bit outside the clear step
  a_write_gray_step :
  assert property (@(posedge wclk) write_settled && !write_clear |=> $countones(
      write_gray_q ^ $past(write_gray_q)
  ) <= 1);

  a_read_gray_step :
  assert property (@(posedge rclk) read_settled && !read_clear |=> $countones(
      read_gray_q ^ $past(read_gray_q)
  ) <= 1);

  a_write_gray_matches :
  assert property (@(posedge wclk) write_settled |-> write_gray_q == (write_bin_q ^ (write_bin_q >> 1)));

  a_read_gray_matches :
  assert property (@(posedge rclk) read_settled |-> read_gray_q == (read_bin_q ^ (read_bin_q >> 1)));

  // pointers hold while the port is closed
  a_write_pointer_holds :
  assert property (@(posedge wclk) !write_open && !write_clear |=> $stable(write_bin_q));

  a_read_pointer_holds :
  assert property (@(posedge rclk) !read_open && !read_clear |=> $stable(read_bin_q));

  // a pointer is emptied only while the far side is closed
  a_write_clears_alone :
  assert property (@(posedge wclk) write_clear && write_bin_q != '0 |-> !read_open);

  a_read_clears_alone :
  assert property (@(posedge rclk) read_clear && read_bin_q != '0 |-> !write_open);

  // offered word stays until taken or the flush closes the port
  a_read_valid_held :
  assert property (@(posedge rclk) r_valid && !r_ready |=> (r_valid && $stable(
      r_data
  )) || !read_open);

  c_full :
  cover property (@(posedge wclk) w_valid && write_open && write_full);

  c_read_after_write_reset :
  cover property (@(posedge wclk) !wrst_n ##1 wrst_n ##[1:$] w_valid && w_ready);

endmodule
