module rb_dec_gf_syndrome_chk
  import rb_dec_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       word_valid,
    input logic [1:0] used,
    input logic [1:0] ends
);

  default clocking cb @(posedge clk);
  endclocking

  // entries of the open row, counted apart from the pass's own position
  int unsigned row_entries_q;
  int unsigned row_entries_next;

  always_comb begin
    row_entries_next = row_entries_q;
    for (int half = 0; half < 2; half++) begin
      if (used[half]) begin
        row_entries_next = ends[half] ? 0 : row_entries_next + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      row_entries_q <= 0;
    end else if (word_valid) begin
      row_entries_q <= row_entries_next;
    end
  end

  // the pass closes its rows where the row pass does, at the eighth entry at the latest
  a_syndrome_row_cut :
  assert property (disable iff (!rst_n) word_valid |-> row_entries_next < GF_DEGREE_MAX);

endmodule
