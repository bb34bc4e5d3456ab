module rb_dec_gf_chk
  import rb_dec_pkg::*;
#(
    localparam int unsigned PositionWidth = $clog2(GF_DEGREE_MAX),
    localparam int unsigned SymbolWidth = $clog2(GF_INFO_MAX),
    localparam int unsigned BitWidth = $clog2(GF_BITS)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start_valid,
    input logic                             start_ready,
    input dec_code_t                        start_code,
    input logic       [ DEC_BUF_ADDR_W-1:0] start_base,
    input logic                             done_valid,
    input logic       [    LDPC_ITER_W-1:0] done_iterations,
    input logic                             buf_rd_en,
    input logic                             bit_valid,
    input logic       [DEC_PART_BITS_W-1:0] bit_addr,
    input logic                             code_want,
    input logic                             code_read,
    input logic                             code_stall,
    input logic                             load_write,
    input gf_vector_t                       load_vector,
    input logic                             posterior_read,
    input logic                             posterior_write,
    input logic                             message_read,
    input logic                             message_write,
    input logic                             entry_live,
    input logic                             entry_last,
    input logic       [  PositionWidth-1:0] entry_position,
    input logic                             row_start,
    input logic                             row_done,
    input logic                             syndrome_start,
    input logic                             syndrome_done,
    input logic       [    LDPC_ITER_W-1:0] limit,
    input logic                             state_idle,
    input logic                             fetch_active,
    input logic                             row_closed,
    input logic                             fetch_valid,
    input logic                             entry_valid,
    input logic       [    LDPC_ITER_W-1:0] iteration,
    input logic                             first_iteration,
    input logic       [       GF_ROW_W-1:0] row,
    input logic       [    SymbolWidth-1:0] output_symbol,
    input logic       [       BitWidth-1:0] output_bit,
    input logic       [DEC_PART_BITS_W-1:0] output_addr
);

  // 31 iterations of 100 rows of 8 entries, each row well under 1,000 cycles
  localparam int unsigned DecodeBound = 1 << 22;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // control state after a cycle in reset, the first cycle out of reset included
  // tests start the design from a random state, so a register that the reset misses fails here
  // even where the logic clears it before use
  logic control_cleared;

  assign control_cleared = state_idle && !fetch_active && !row_closed && !fetch_valid &&
      !posterior_read && !entry_valid && iteration == '0 && !first_iteration && row == '0 &&
      output_symbol == '0 && output_bit == '0 && output_addr == '0 && !bit_valid && !done_valid;

  // not disabled in reset, and no $past, which reads as a reset cycle before the first edge
  a_control_reset :
  assert property (disable iff (1'b0) !rst_n |=> control_cleared);

  // codeword tracking
  logic        open_q;
  int unsigned open_cycles_q;
  int unsigned bits_expected_q;
  int unsigned bits_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_cycles_q <= 0;
      bits_seen_q <= 0;
    end else if (start_valid && start_ready) begin
      open_q <= 1'b1;
      open_cycles_q <= 0;
      bits_seen_q <= 0;
      bits_expected_q <= GF_BITS * (32'(start_code.size.columns) - 32'(start_code.size.rows));
    end else begin
      if (done_valid) open_q <= 1'b0;
      if (open_q) open_cycles_q <= open_cycles_q + 1;
      if (bit_valid) bits_seen_q <= bits_seen_q + 1;
    end
  end

  // start and done
  a_start_held :
  assert property (start_valid && !start_ready |=> start_valid && $stable(
      start_code
  ) && $stable(
      start_base
  ));
  a_start_settings :
  assert property (start_valid && start_ready |->
                   start_code.size.rows != '0 &&
                   32'(start_code.size.rows) <= GF_ROWS_MAX &&
                   start_code.size.columns > LDPC_COL_W'(start_code.size.rows) &&
                   32'(start_code.size.columns) <= GF_COLS_MAX &&
                   32'(start_code.size.columns) - 32'(start_code.size.rows) <= GF_INFO_MAX);
  a_start_idle :
  assert property (start_valid && start_ready |-> !open_q || done_valid);
  a_busy_after_start :
  assert property (start_valid && start_ready |=> !start_ready);
  a_done_open :
  assert property (done_valid |-> open_q);
  a_done_pulse :
  assert property (done_valid |=> !done_valid);
  a_done_iterations :
  assert property (done_valid |-> done_iterations != '0 &&
                   (done_iterations <= limit || limit == '0));
  a_progress :
  assert property (open_q |-> open_cycles_q < DecodeBound);

  // job buffer and bits
  a_buffer_open :
  assert property (buf_rd_en |-> open_q);
  a_bit_open :
  assert property (bit_valid |-> open_q && !done_valid);
  a_bit_order :
  assert property (bit_valid |-> 32'(bit_addr) == bits_seen_q);
  a_bits_complete :
  assert property (done_valid |-> bits_seen_q == bits_expected_q);

  // code memory: a stalled cycle asks for nothing
  a_code_read_wanted :
  assert property (code_read == code_want);
  a_code_stall :
  assert property (code_stall |-> !code_want);
  a_code_open :
  assert property (code_want |-> open_q);

  // one access a cycle on each memory
  a_posterior_port :
  assert property ($onehot0({load_write, posterior_read, posterior_write}));
  a_message_port :
  assert property (!(message_read && message_write));

  // soft values of -7 to 7 give costs of at most 42
  function automatic logic cost_in_range(gf_vector_t vector);
    for (int element = 0; element < GF_SIZE; element++) begin
      if (32'(vector[element]) > GF_CHANNEL_MAX) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_load_cost_range :
  assert property (load_write |-> cost_in_range(load_vector));

  // rows run one at a time, so a row reads only what the row before has written
  logic row_open_q;
  logic syndrome_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_open_q <= 1'b0;
      syndrome_open_q <= 1'b0;
    end else begin
      if (row_done) row_open_q <= 1'b0;
      if (row_start) row_open_q <= 1'b1;
      if (syndrome_start) syndrome_open_q <= 1'b1;
      if (syndrome_done) syndrome_open_q <= 1'b0;
    end
  end

  a_row_alone :
  assert property (row_start |-> !row_open_q || row_done);
  a_row_done_open :
  assert property (row_done |-> row_open_q);
  a_posterior_in_row :
  assert property (posterior_read || posterior_write |-> row_open_q);
  a_load_alone :
  assert property (load_write |-> !row_open_q && !syndrome_open_q);
  a_syndrome_alone :
  assert property (syndrome_start |-> row_done && !row_start);
  a_syndrome_no_row :
  assert property (syndrome_open_q |-> !row_open_q);

  // a row ends at its eighth entry even without last
  a_row_degree :
  assert property (entry_live && &entry_position |-> entry_last);

endmodule
