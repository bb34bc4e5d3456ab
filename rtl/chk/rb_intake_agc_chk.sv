module rb_intake_agc_chk
  import rb_intake_pkg::*;
#(
    parameter int unsigned PATHS = 1
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [PATHS-1:0][     HIST_BINS-1:0][BIN_W-1:0] live_bins,
    input logic [PATHS-1:0][WINDOW_COUNT_W-1:0]            count
);

  localparam int unsigned SumWidth = BIN_W + $clog2(HIST_BINS);

  for (genvar p = 0; p < PATHS; p++) begin : g_path
    logic [SumWidth-1:0] total;

    always_comb begin
      total = '0;
      for (int b = 0; b < HIST_BINS; b++) total += SumWidth'(live_bins[p][b]);
    end

    // each sample adds one count for I and one for Q
    a_bins_match_count :
    assert property (@(posedge clk) disable iff (!rst_n) total == SumWidth'(2 * count[p]))
    else
      $error("intake: histogram of path %0d holds %0d counts for %0d samples", p, total, count[p]);

    a_window_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        count[p] < WINDOW_COUNT_W'(1 << (WINDOW_MIN_LOG2 + WINDOW_MAX_STEP)))
    else $error("intake: window count of path %0d passed the longest window", p);
  end

endmodule
