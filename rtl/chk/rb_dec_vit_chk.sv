module rb_dec_vit_chk
  import rb_dec_pkg::*;
#(
    parameter int unsigned QUEUE_SYMBOLS = 16
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         start_valid,
    input logic                                         start_ready,
    input logic                                         start_continuous,
    input logic                                         start_zero,
    input dec_code_ctrl_t                               start_code,
    input logic           [             VIT_STEP_W-1:0] start_steps,
    input logic           [             VIT_STEP_W-1:0] start_bits,
    input logic           [         DEC_BUF_ADDR_W-1:0] start_base,
    input logic           [  VIT_STATES*VIT_SAVE_W-1:0] start_metrics,
    input logic                                         buf_rd_en,
    input logic                                         bit_valid,
    input logic           [        DEC_PART_BITS_W-1:0] bit_addr,
    input logic                                         done_valid,
    input logic                                         metric_update,
    input logic           [           VIT_METRIC_W-1:0] metrics         [VIT_STATES],
    input logic           [$clog2(QUEUE_SYMBOLS+1)-1:0] queue_count,
    input logic                                         window_saved,
    input logic           [           VIT_METRIC_W-1:0] window_metrics  [VIT_STATES],
    input logic           [           VIT_METRIC_W-1:0] window_cost,
    input logic                                         final_found,
    input logic           [            VIT_STATE_W-1:0] final_state
);

  // every state is six steps from any other, at most 14 a step
  localparam int unsigned SpreadMax = 2 * DEC_SOFT_MAX * VIT_TAIL;
  localparam int unsigned BlockSpreadMax = VIT_START_METRIC + SpreadMax;
  localparam int unsigned MetricTop = (1 << VIT_METRIC_W) - 1 - 2 * DEC_SOFT_MAX;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  typedef logic [VIT_METRIC_W-1:0] metric_set_t[VIT_STATES];

  function automatic int spread_of(input metric_set_t flat);
    int low = int'(flat[0]);
    int high = low;
    for (int n = 1; n < VIT_STATES; n++) begin
      if (int'(flat[n]) < low) low = int'(flat[n]);
      if (int'(flat[n]) > high) high = int'(flat[n]);
    end
    return high - low;
  endfunction

  function automatic int highest_of(input metric_set_t flat);
    int high = 0;
    for (int n = 0; n < VIT_STATES; n++) begin
      if (int'(flat[n]) > high) high = int'(flat[n]);
    end
    return high;
  endfunction

  function automatic int lowest_state_of(input metric_set_t flat);
    int state = 0;
    for (int n = 1; n < VIT_STATES; n++) begin
      if (flat[n] < flat[state]) state = n;
    end
    return state;
  endfunction

  // job tracking
  logic                            accept;
  logic                            open_q;
  logic                            continuous_q;
  logic [          VIT_STEP_W-1:0] bits_q;
  logic [          VIT_STEP_W-1:0] updates_q;
  logic [          VIT_STEP_W-1:0] bits_seen_q;
  logic [(1<<DEC_PART_BITS_W)-1:0] bit_seen_q;

  assign accept = start_valid && start_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (accept) begin
      open_q <= 1'b1;
    end else if (done_valid) begin
      open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      continuous_q <= start_continuous;
      bits_q <= start_bits;
      updates_q <= '0;
      bits_seen_q <= '0;
      bit_seen_q <= '0;
    end else begin
      if (metric_update) updates_q <= updates_q + 1'b1;
      if (bit_valid) begin
        bits_seen_q <= bits_seen_q + 1'b1;
        bit_seen_q[bit_addr] <= 1'b1;
      end
    end
  end

  // start handshake
  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !start_ready);
  a_controls_known :
  assert property (!$isunknown({start_valid, start_ready, buf_rd_en, bit_valid, done_valid}));
  a_start_held :
  assert property (start_valid && !start_ready |=> start_valid && $stable(
      {start_continuous, start_zero, start_code, start_steps, start_bits, start_base, start_metrics}
  ));
  a_block_job :
  assert property (accept && !start_continuous |->
                   start_bits >= VIT_STEP_W'(1) &&
                   start_bits <= VIT_STEP_W'(VIT_BLOCK_BITS_MAX) &&
                   start_steps == start_bits + VIT_STEP_W'(VIT_TAIL));
  a_window_job :
  assert property (accept && start_continuous |->
                   start_bits >= VIT_STEP_W'(1) &&
                   start_bits <= VIT_STEP_W'(VIT_WINDOW_MAX) &&
                   start_steps == start_bits + VIT_STEP_W'(VIT_DEPTH));
  a_busy_until_done :
  assert property (accept |=> !start_ready until done_valid);
  a_done_pulse :
  assert property (done_valid |=> !done_valid);
  a_done_in_job :
  assert property (done_valid |-> open_q);

  // buffer reads and decoded bits stay inside the job
  a_reads_in_job :
  assert property (buf_rd_en |-> open_q);
  a_bit_in_job :
  assert property (bit_valid |-> open_q && VIT_STEP_W'(bit_addr) < bits_q);
  a_bit_once :
  assert property (bit_valid |-> !bit_seen_q[bit_addr]);
  a_bits_before_done :
  assert property (done_valid |-> bits_seen_q == bits_q && !bit_valid);

  // datapath invariants
  a_queue_bounded :
  assert property (open_q |-> int'(queue_count) <= QUEUE_SYMBOLS);
  a_metric_headroom :
  assert property (open_q |-> highest_of(metrics) <= MetricTop);
  a_window_spread :
  assert property (open_q && continuous_q |-> spread_of(metrics) <= SpreadMax);
  a_block_spread :
  assert property (open_q && !continuous_q |-> spread_of(
      metrics
  ) <= (updates_q >= VIT_STEP_W'(VIT_TAIL) ? SpreadMax : BlockSpreadMax));
  a_window_cost_lowest :
  assert property (window_saved |-> window_cost == window_metrics[lowest_state_of(window_metrics)]);
  a_final_state_lowest :
  assert property (final_found |-> int'(final_state) == lowest_state_of(metrics));
  a_saved_fit :
  assert property (window_saved |-> highest_of(window_metrics) - int'(window_cost) <= SpreadMax);

  c_block :
  cover property (accept && !start_continuous);
  c_window_saved :
  cover property (accept && start_continuous && !start_zero);
  c_odd_base :
  cover property (accept && start_base[0]);
  c_last_buffer_word :
  cover property (accept && start_base[2:0] == 3'd7);

  // a job reads exactly the buffer words that hold its symbols
  int words_expected_q;
  int words_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_expected_q <= 0;
      words_read_q <= 0;
    end else if (start_valid && start_ready) begin
      words_expected_q <= (2 * int'(start_steps) + int'(start_base) % 8 + 7) / 8;
      words_read_q <= 0;
    end else if (buf_rd_en) begin
      words_read_q <= words_read_q + 1;
    end
  end

  a_words_read :
  assert property (done_valid |-> words_read_q == words_expected_q);

endmodule
