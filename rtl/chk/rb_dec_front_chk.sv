module rb_dec_front_chk #(
    parameter int unsigned FIFO_DEPTH = 4,
    parameter int unsigned STREAM_W   = 7
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        push,
    input logic                        pop,
    input logic [$clog2(FIFO_DEPTH):0] fifo_count,
    input logic                        head_item,
    input logic [        STREAM_W-1:0] head_stream,
    input logic                        p1_item,
    input logic [        STREAM_W-1:0] p1_stream,
    input logic                        p2_item,
    input logic [        STREAM_W-1:0] p2_stream,
    input logic                        p3_item,
    input logic [        STREAM_W-1:0] p3_stream,
    input logic                        p2_active,
    input logic                        p3_active,
    input logic                        window_end,
    input logic                        window_pending,
    input logic                        window_job,
    input logic                        mem_rd_valid,
    input logic                        mem_rd_ready,
    input logic                        mem_rd_data_valid,
    input logic                        ev_full,
    input logic                        ev_overwrite
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // link FIFO
  a_link_fifo_overflow :
  assert property (push |-> fifo_count < ($clog2(FIFO_DEPTH) + 1)'(FIFO_DEPTH) || pop);

  a_link_fifo_underflow :
  assert property (pop |-> fifo_count != '0);

  a_link_fifo_count :
  assert property (fifo_count <= ($clog2(FIFO_DEPTH) + 1)'(FIFO_DEPTH));

  // a stream's state is read only after its last write
  a_issue_after_write :
  assert property (pop && head_item |->
      !(p1_item && p1_stream == head_stream) && !(p2_item && p2_stream == head_stream) &&
      !(p3_item && p3_stream == head_stream));

  a_state_port :
  assert property (pop && head_item |-> !p3_item);

  // symbol memory: the read of a symbol word and its write never meet a job read
  a_symbol_port :
  assert property (!(p2_active && p3_active));

  a_read_grant :
  assert property (mem_rd_ready |-> !p2_active && !p3_active);

  a_read_latency :
  assert property (mem_rd_valid && mem_rd_ready |-> ##2 mem_rd_data_valid);

  a_read_data_once :
  assert property (mem_rd_data_valid |-> $past(mem_rd_valid && mem_rd_ready, 2));

  // a continuous window ends only after the job of the one before it
  a_window_pending :
  assert property (window_end |-> !window_pending || window_job);

  // the two drop events never fall in one cycle
  a_drop_events :
  assert property (!(ev_full && ev_overwrite));

  c_fifo_three :
  cover property (fifo_count == ($clog2(FIFO_DEPTH) + 1)'(3));

  c_drop_full :
  cover property (ev_full);

  c_drop_overwrite :
  cover property (ev_overwrite);

endmodule
