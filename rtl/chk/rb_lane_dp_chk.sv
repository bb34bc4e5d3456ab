module rb_lane_dp_chk
  import rb_pkg::*;
  import rb_lane_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         stall,
    input logic                         group_valid,
    input logic                         group_first,
    input logic                         group_bank,
    input logic [          N_BANKS-1:0] bank_boundary,
    input logic [SAMPLES_PER_CYCLE-1:0] post,
    input logic                         wrap_any,
    input logic [     SAMPLE_IDX_W-1:0] wrap_sample
);

  // samples from the boundary on, per group; a pass splits at one sample and every sample
  // falls on exactly one side
  logic                         step;
  logic                         post_open_q;
  logic                         post_open;
  logic [SAMPLES_PER_CYCLE-1:0] tail;

  assign step = group_valid && !stall;
  assign post_open = post_open_q && !group_first;
  assign tail = SAMPLES_PER_CYCLE'({SAMPLES_PER_CYCLE{1'b1}} << wrap_sample);

  always_ff @(posedge clk) begin
    if (!rst_n) post_open_q <= 1'b0;
    else if (step) post_open_q <= post_open || post != '0;
  end

  a_split_no_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && !bank_boundary[group_bank] |-> post == '0)
  else $error("samples split off in a pass without a boundary");

  a_split_once :
  assert property (@(posedge clk) disable iff (!rst_n) step && post_open |-> post == '1)
  else $error("sample returned to the closed integration after the boundary");

  a_split_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && !post_open && post != '0 |-> wrap_any && post == tail)
  else $error("integration split away from the first sample past the epoch");

endmodule
