module rb_dec_ldpc_chk
  import rb_dec_pkg::*;
#(
    localparam int unsigned PositionWidth = $clog2(LDPC_DEGREE_MAX),
    localparam int unsigned MessageWordWidth = DEC_CODE_ADDR_W - 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start_valid,
    input logic                             start_ready,
    input dec_code_t                        start_code,
    input logic      [  DEC_BUF_ADDR_W-1:0] start_base,
    input logic                             done_valid,
    input logic      [     LDPC_ITER_W-1:0] done_iterations,
    input logic                             buf_rd_en,
    input logic                             bit_valid,
    input logic      [ DEC_PART_BITS_W-1:0] bit_addr,
    input logic                             code_want,
    input logic                             code_read,
    input logic                             code_stall,
    input logic                             load_write,
    input logic                             posterior_read,
    input logic                             posterior_write,
    input logic                             write_issue,
    input logic                             message_read,
    input logic                             message_write,
    input logic                             entry_live,
    input logic                             entry_last,
    input logic      [   PositionWidth-1:0] entry_position,
    input logic      [      LDPC_COL_W-1:0] column,
    input logic      [      LDPC_COL_W-1:0] column_end,
    input logic                             pipeline_busy,
    input logic                             gather_valid,
    input logic      [MessageWordWidth-1:0] gather_word,
    input logic                             gather_next_valid,
    input logic      [MessageWordWidth-1:0] gather_next_word,
    input logic                             deciding,
    input logic      [ DEC_PART_BITS_W-1:0] output_end,
    input logic      [     LDPC_ITER_W-1:0] limit
);

  // entries are at most 8,192 and rows 600, so the slowest codeword at 31 iterations
  // stays well inside this
  localparam int unsigned DecodeBound = 1 << 20;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // codeword tracking
  logic        open_q;
  int unsigned open_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_cycles_q <= 0;
    end else if (start_valid && start_ready) begin
      open_q <= 1'b1;
      open_cycles_q <= 0;
    end else if (done_valid) begin
      open_q <= 1'b0;
    end else if (open_q) begin
      open_cycles_q <= open_cycles_q + 1;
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
                   start_code.size.columns > LDPC_COL_W'(start_code.size.rows) &&
                   32'(start_code.size.columns) <= LDPC_COLS_MAX);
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
  assert property (bit_valid |-> open_q);
  a_bit_range :
  assert property (bit_valid |-> bit_addr <= output_end);
  a_bit_order :
  assert property (bit_valid && !$past(bit_valid) |-> bit_addr == '0);
  a_bit_next :
  assert property (bit_valid && $past(bit_valid) |-> bit_addr == $past(bit_addr) + 1'b1);
  a_bits_complete :
  assert property (done_valid |-> $past(bit_valid) && $past(bit_addr) == output_end);

  // code memory reads
  a_code_read_wanted :
  assert property (code_read |-> code_want);
  a_code_stall_read :
  assert property (code_stall |-> !code_read);
  a_code_idle :
  assert property (!open_q |-> !code_want);

  // memory ports
  a_posterior_port :
  assert property ($onehot0({load_write, posterior_read, posterior_write}));
  a_message_port :
  assert property (!(message_read && message_write));

  // the read pass reads no posterior while the write pass of the row before is in flight
  a_posterior_order :
  assert property (posterior_read |-> !posterior_write && !write_issue);
  a_write_pass_alone :
  assert property (write_issue |-> !pipeline_busy);

  // code memory contents
  a_row_degree :
  assert property (entry_live && &entry_position |-> entry_last);
  a_column_range :
  assert property (posterior_read |-> column <= column_end);

  // message gathering: entries come in order, so a word is complete when the next begins
  a_gather_order :
  assert property (gather_next_valid && gather_valid |->
                   gather_next_word == gather_word ||
                   gather_next_word == gather_word + 1'b1);
  a_gather_flushed :
  assert property (deciding |-> !gather_valid);

endmodule
