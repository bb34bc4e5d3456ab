// verilator lint_off UNUSEDSIGNAL
// the harness reads only the sums of the writeback and the dump
module rb_lane_finish_formal
  import rb_pkg::*;
  import rb_lane_pkg::*;
(
    input logic         clk,
    input job_t         job,
    input lane_setup_t  setup,
    input pass_result_t lobe0,
    input pass_result_t lobe1
);

  writeback_t wb;
  dump_t dump;
  logic boundary;

  rb_lane_finish dut (
      .job     (job),
      .setup   (setup),
      .lobe0   (lobe0),
      .lobe1   (lobe1),
      .lfsr    ('0),
      .wb      (wb),
      .dump    (dump),
      .boundary(boundary)
  );

  // saturating sum of a running integration and a chunk part, from its own arithmetic
  function automatic logic [SUM_W-1:0] add_clamped(input logic [SUM_W-1:0] sum,
                                                   input logic [CHUNK_SUM_W-1:0] part);
    logic signed [SUM_W+1:0] total;
    total = (SUM_W + 2)'($signed(sum)) + (SUM_W + 2)'($signed(part));
    if (total > (SUM_W + 2)'(2 ** (SUM_W - 1) - 1)) return {1'b0, {(SUM_W - 1) {1'b1}}};
    if (total < -(SUM_W + 2)'(2 ** (SUM_W - 1))) return {1'b1, {(SUM_W - 1) {1'b0}}};
    return total[SUM_W-1:0];
  endfunction

  pass_result_t result[N_LOBES];

  assign result[0] = lobe0;
  assign result[1] = lobe1;

  // the closed integration gets its running sums plus the samples before the boundary and
  // the opened one the samples from it; without a boundary the running sums take the chunk
  always_comb begin
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      for (int tap = 0; tap < N_TAPS; tap++) begin
        if (setup.boundary) begin
          assert (dump.sums[lobe][tap].i == add_clamped(
              job.dyn.sums[lobe][tap].i, result[lobe].pre[tap][0]
          ));
          assert (dump.sums[lobe][tap].q == add_clamped(
              job.dyn.sums[lobe][tap].q, result[lobe].pre[tap][1]
          ));
          assert (wb.dyn.sums[lobe][tap].i == SUM_W'($signed(result[lobe].post[tap][0])));
          assert (wb.dyn.sums[lobe][tap].q == SUM_W'($signed(result[lobe].post[tap][1])));
        end else begin
          assert (wb.dyn.sums[lobe][tap].i == add_clamped(
              job.dyn.sums[lobe][tap].i, result[lobe].pre[tap][0]
          ));
          assert (wb.dyn.sums[lobe][tap].q == add_clamped(
              job.dyn.sums[lobe][tap].q, result[lobe].pre[tap][1]
          ));
        end
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
