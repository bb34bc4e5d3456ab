// least ring slack of the acquisition snapshot's reads, and the level sums of the words read
package tb_snap_pkg;

  // set once both resets have been held, because the synchronized reset starts unknown
  bit armed = 1'b0;
  real least_slack = 1.0;
  int unsigned reads = 0;
  int unsigned words = 0;
  longint sum_i = 0;
  longint sum_q = 0;

endpackage

module tb_snap_probe
  import rb_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    req_valid,
    input logic                                    req_ready,
    input stream_t                                 req_stream,
    input logic    [     WPOS_W-1:0]               req_wpos,
    input logic    [  N_STREAMS-1:0][SCOUNT_W-1:0] written,
    input logic                                    resp_valid,
    input logic    [RING_WORD_W-1:0]               resp_data
);

  always @(posedge clk) begin
    if (tb_snap_pkg::armed && rst_n && resp_valid) begin
      tb_snap_pkg::words++;
      for (int k = 0; k < 32; k++) begin
        tb_snap_pkg::sum_i += 2 * longint'($signed(resp_data[8*k+:4])) + 1;
        tb_snap_pkg::sum_q += 2 * longint'($signed(resp_data[8*k+4+:4])) + 1;
      end
    end
  end

  always @(posedge clk) begin
    real depth;
    real slack;
    if (tb_snap_pkg::armed && rst_n && req_valid && req_ready) begin
      depth = (req_stream == STREAM_E5L || req_stream == STREAM_E5U) ? 8192.0 : 16384.0;
      slack = 1.0 - (real'(written[req_stream]) - 32.0 * real'(req_wpos)) / depth;
      tb_snap_pkg::reads++;
      if (slack < tb_snap_pkg::least_slack) tb_snap_pkg::least_slack = slack;
    end
  end

endmodule

bind rb_acq tb_snap_probe u_snap_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (snap_rd.req_valid),
    .req_ready (snap_rd.req_ready),
    .req_stream(snap_rd.req_stream),
    .req_wpos  (snap_rd.req_wpos),
    .written   (ring_status.written),
    .resp_valid(snap_rd.resp_valid),
    .resp_data (snap_rd.resp_data)
);
