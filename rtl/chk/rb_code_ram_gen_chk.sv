module rb_code_ram_gen_chk #(
    parameter int PART_SLOTS   = 2,
    parameter int PART_COUNT_W = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    plan_push,
    input logic                    part_pop,
    input logic [PART_COUNT_W-1:0] part_count_q,
    input logic                    fetch_valid,
    input logic                    fetch_taken,
    input logic                    fill_valid,
    input logic                    fetch_wait,
    input logic                    out_valid,
    input logic                    out_ready,
    input logic                    extract_valid_q,
    input logic                    extract_last_q,
    input logic                    extract_consume
);

  // part queue
  a_part_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_push |-> part_count_q != PART_COUNT_W'(PART_SLOTS) || part_pop);

  a_part_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) part_pop |-> part_count_q != '0);

  a_part_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) part_count_q <= PART_COUNT_W'(PART_SLOTS));

  // one fetch in flight
  a_fetch_held :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid && !fetch_taken |=> fetch_valid);

  a_fill_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fetch_wait);

  // a finished beat never overwrites one the port has not taken
  a_beat_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      extract_valid_q && extract_last_q && extract_consume |-> !out_valid || out_ready);

endmodule
