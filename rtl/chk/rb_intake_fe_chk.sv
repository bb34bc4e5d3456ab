module rb_intake_fe_chk
  import rb_pkg::*;
  import rb_intake_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input e5_mode_t                mode,
    input logic                    mode_change,
    input path_cfg_t [N_PATHS-1:0] paths,
    input logic      [ GAIN_W-1:0] agc_l1_gain,
    input logic      [ GAIN_W-1:0] agc_e5a_gain,
    input logic      [ GAIN_W-1:0] agc_e5b_gain,
    input logic                    l1_take,
    input csample_t                l1_sample,
    input logic                    l1_out_valid,
    input csample_t                l1_out_sample,
    input logic                    e5_take,
    input logic                    e5_upper,
    input csample_t                e5_sample,
    input logic                    e5_out_valid,
    input logic                    e5_out_path,
    input csample_t                e5_out_sample
);

  localparam int unsigned RunWidth = 4;

  logic [GAIN_W-1:0] gains[N_PATHS];
  logic [N_PATHS-1:0] plain;
  logic [N_PATHS-1:0][RunWidth-1:0] plain_run_q;
  logic [RunWidth-1:0] l1_run_q;
  logic [RunWidth-1:0] e5_run_q;

  assign gains = '{agc_l1_gain, agc_e5a_gain, agc_e5b_gain};

  // paths whose every stage passes samples unchanged, and for how long
  for (genvar p = 0; p < N_PATHS; p++) begin : g_plain
    assign plain[p] = paths[p].dc_shift == '0 && !paths[p].blank_en &&
        paths[p].notch_en == '0 && paths[p].requant_shift == '0;

    always_ff @(posedge clk) begin
      if (!rst_n || !plain[p]) plain_run_q[p] <= '0;
      else if (plain_run_q[p] != '1) plain_run_q[p] <= plain_run_q[p] + RunWidth'(1);
    end

    a_gain_preset :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        !paths[p].agc_en
    ) && !(p == PATH_E5B && $past(
        mode
    ) == E5_FULL_BAND) |-> gains[p] == $past(
        paths[p].agc_preset
    ))
    else $error("intake: gain word %0d is not its preset while its AGC is off", p);
  end

  // cycles since reset, and since the last mode change for the E5 chain
  always_ff @(posedge clk) begin
    if (!rst_n) l1_run_q <= '0;
    else if (l1_run_q != '1) l1_run_q <= l1_run_q + RunWidth'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || mode_change) e5_run_q <= '0;
    else if (e5_run_q != '1) e5_run_q <= e5_run_q + RunWidth'(1);
  end

  a_e5b_gain_full_band :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      mode
  ) == E5_FULL_BAND |-> agc_e5b_gain == GAIN_RESET)
  else $error("intake: E5b gain word moved in full-band mode");

  // chain latency and order
  a_l1_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_run_q > RunWidth'(CHAIN_LATENCY) |-> l1_out_valid == $past(
      l1_take, CHAIN_LATENCY
  ))
  else $error("intake: L1 chain output does not follow its input by %0d cycles", CHAIN_LATENCY);

  a_e5_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      e5_run_q > RunWidth'(CHAIN_LATENCY) |-> e5_out_valid == $past(
      e5_take, CHAIN_LATENCY
  ) && (!e5_out_valid || e5_out_path == $past(
      e5_upper, CHAIN_LATENCY
  )))
  else $error("intake: E5 chain output does not follow its input by %0d cycles", CHAIN_LATENCY);

  // with every stage off, samples pass bit for bit
  a_l1_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_out_valid && plain_run_q[PATH_L1] > RunWidth'(CHAIN_LATENCY) &&
      l1_run_q > RunWidth'(CHAIN_LATENCY) |-> l1_out_sample == $past(
      l1_sample, CHAIN_LATENCY
  ))
  else $error("intake: L1 sample changed with conditioning off");

  a_e5a_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      e5_out_valid && !e5_out_path && plain_run_q[PATH_E5A] > RunWidth'(CHAIN_LATENCY) &&
      e5_run_q > RunWidth'(CHAIN_LATENCY) |-> e5_out_sample == $past(
      e5_sample, CHAIN_LATENCY
  ))
  else $error("intake: E5 or E5L sample changed with conditioning off");

  a_e5b_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      e5_out_valid && e5_out_path && plain_run_q[PATH_E5B] > RunWidth'(CHAIN_LATENCY) &&
      e5_run_q > RunWidth'(CHAIN_LATENCY) |-> e5_out_sample == $past(
      e5_sample, CHAIN_LATENCY
  ))
  else $error("intake: E5U sample changed with conditioning off");

endmodule
