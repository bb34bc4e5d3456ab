module rb_cover_loop
  import rb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_write,
    input logic        [  CH_W-1:0] init_ch,
    input logic                     closed_write,
    input logic        [  CH_W-1:0] ch,
    input logic                     split,
    input logic signed [DISC_W-1:0] code_disc,
    input loop_mode_t               mode_in,
    input loop_mode_t               mode_out,
    input logic                     aid_valid,
    input logic                     aid_on,
    input logic                     sp_event,
    input logic                     coast_timeout,
    input logic                     open_update
);

  localparam logic signed [DISC_W-1:0] OffPeakDisc = DISC_W'(8192);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic tracking_in;
  logic tracking_out;

  assign tracking_in  = mode_in == MODE_PLL || mode_in == MODE_SUBCARRIER;
  assign tracking_out = mode_out == MODE_PLL || mode_out == MODE_SUBCARRIER;

  // mode switches of closed updates
  c_settle_pll :
  cover property (closed_write && mode_in == MODE_CODE_ONLY && mode_out == MODE_PLL);
  c_settle_subcarrier :
  cover property (closed_write && mode_in == MODE_CODE_ONLY && mode_out == MODE_SUBCARRIER);
  c_code_only_held :
  cover property (closed_write && mode_in == MODE_CODE_ONLY && mode_out == MODE_CODE_ONLY);
  c_pll_tracking :
  cover property (closed_write && mode_in == MODE_PLL && mode_out == MODE_PLL);
  c_subcarrier_tracking :
  cover property (closed_write && mode_in == MODE_SUBCARRIER && mode_out == MODE_SUBCARRIER);
  c_lock_lost_to_fll :
  cover property (closed_write && tracking_in && mode_out == MODE_FLL);
  c_lock_lost_to_coast :
  cover property (closed_write && tracking_in && mode_out == MODE_COAST);
  c_fll_held :
  cover property (closed_write && mode_in == MODE_FLL && mode_out == MODE_FLL);
  c_frequency_lock :
  cover property (closed_write && mode_in == MODE_FLL && tracking_out);
  c_fll_to_coast :
  cover property (closed_write && mode_in == MODE_FLL && mode_out == MODE_COAST);
  c_coast_held :
  cover property (closed_write && mode_in == MODE_COAST && mode_out == MODE_COAST);
  c_coast_to_fll :
  cover property (closed_write && mode_in == MODE_COAST && mode_out == MODE_FLL);
  c_coast_timeout :
  cover property (closed_write && coast_timeout && mode_out == MODE_CODE_ONLY);
  c_side_peak_step :
  cover property (closed_write && sp_event && mode_out == MODE_SUBCARRIER);
  c_side_peak_limit :
  cover property (closed_write && mode_in == MODE_SUBCARRIER && mode_out == MODE_CODE_ONLY);
  c_open_update :
  cover property (open_update);

  // aiding monitor
  c_aiding_on :
  cover property (closed_write && aid_valid && !aid_on);
  c_aiding_off :
  cover property (closed_write && !aid_valid && aid_on);

  // A start is taken as off the main peak when its first closed update in
  // code-only mode shows the envelope discriminator at a quarter of full scale,
  // about a third of a chip for AltBOC, where the split correlator has its
  // first side peak.
  logic [MAX_CHANNELS-1:0] first_seen_q;
  logic [MAX_CHANNELS-1:0] off_peak_q;
  logic off_peak_now;

  assign off_peak_now = code_disc >= OffPeakDisc || code_disc <= -OffPeakDisc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_seen_q <= '0;
      off_peak_q   <= '0;
    end else begin
      if (closed_write && mode_in == MODE_CODE_ONLY && !first_seen_q[ch]) begin
        first_seen_q[ch] <= 1'b1;
        off_peak_q[ch]   <= split && off_peak_now;
      end
      if (init_write) begin
        first_seen_q[init_ch] <= 1'b0;
        off_peak_q[init_ch]   <= 1'b0;
      end
    end
  end

  c_side_peak_start_settled :
  cover property (closed_write && off_peak_q[ch] && mode_in == MODE_CODE_ONLY
      && mode_out == MODE_SUBCARRIER);

endmodule
