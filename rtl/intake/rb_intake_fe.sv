module rb_intake_fe
  import rb_pkg::*;
  import rb_intake_pkg::*;
#(
    parameter int unsigned TAG_W   = 4,
    parameter int unsigned COUNT_W = 32
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                l1_valid,
    input  logic [SAMPLE_W-1:0] l1_i,
    input  logic [SAMPLE_W-1:0] l1_q,
    input  logic                e5_valid,
    input  logic [SAMPLE_W-1:0] e5_i,
    input  logic [SAMPLE_W-1:0] e5_q,
    input  logic                e5_sb,
    output logic [  TICK_W-1:0] tick,
    output logic [  GAIN_W-1:0] agc_l1_gain,
    output logic [  GAIN_W-1:0] agc_e5a_gain,
    output logic [  GAIN_W-1:0] agc_e5b_gain,

    input logic                    cfg_valid,
    input logic      [  TAG_W-1:0] cfg_tag,
    input e5_mode_t                cfg_mode,
    input path_cfg_t [N_PATHS-1:0] cfg_paths,

    output logic                       status_valid,
    input  logic                       status_ready,
    output logic                       status_open,
    output logic         [  TAG_W-1:0] status_tag,
    output e5_mode_t                   status_mode,
    output logic         [COUNT_W-1:0] status_l1_drops,
    output logic         [COUNT_W-1:0] status_e5_drops,
    output path_status_t [N_PATHS-1:0] status_paths,

    output logic   l1_w_valid,
    input  logic   l1_w_ready,
    output group_t l1_w_group,
    output logic   e5_w_valid,
    input  logic   e5_w_ready,
    output group_t e5_w_group
);

  localparam int unsigned E5Paths = 2;

  logic [TICK_W-1:0] tick_q;
  logic [TICK_W-1:0] chain_tick;

  logic open_q;
  logic [TAG_W-1:0] tag_q;
  e5_mode_t mode_q;
  logic mode_change;
  path_cfg_t [N_PATHS-1:0] paths_q;
  logic [N_PATHS-1:0][NOTCHES-1:0][PRESET_COUNT_W-1:0] preset_count_q;
  logic [N_PATHS-1:0][NOTCHES-1:0] preset_load_q;
  path_status_t [N_PATHS-1:0] chain_status;

  logic l1_out_valid;
  // verilator lint_off UNUSEDSIGNAL
  // the L1 chain has one path
  logic l1_out_path;
  // verilator lint_on UNUSEDSIGNAL
  csample_t l1_out_sample;
  logic e5_out_valid;
  logic e5_out_path;
  csample_t e5_out_sample;

  logic l1_take;
  logic e5_take;
  logic e5_upper;
  logic l1_done;
  logic e5a_done;
  logic e5b_done;
  logic [GROUP_W-1:0] l1_samples;
  logic [GROUP_W-1:0] e5a_samples;
  logic [GROUP_W-1:0] e5b_samples;
  logic [TICK_W-1:0] l1_first_tick;
  logic [TICK_W-1:0] e5a_first_tick;
  logic [TICK_W-1:0] e5b_first_tick;

  logic l1_pending_q;
  logic e5a_pending_q;
  logic e5b_pending_q;
  logic l1_hold_q;
  logic e5_hold_q;
  group_t l1_group_q;
  group_t e5_group_q;
  logic l1_hold_free;
  logic e5_hold_free;
  logic l1_lost;
  logic e5a_lost;
  logic e5b_lost;

  logic [COUNT_W-1:0] l1_drops_q;
  logic [COUNT_W-1:0] e5_drops_q;

  // time base
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + TICK_W'(1);
    end
  end

  assign tick = tick_q;

  // configuration in force
  assign mode_change = cfg_valid && (!open_q || cfg_mode != mode_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      tag_q  <= '0;
      mode_q <= E5_FULL_BAND;
    end else if (cfg_valid) begin
      open_q <= 1'b1;
      tag_q  <= cfg_tag;
      mode_q <= cfg_mode;
    end
  end

  // conditioning settings
  // the first word after reset, and any word with a new preset count, loads the
  // presets one cycle later, when the new settings are in force.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paths_q        <= {N_PATHS{PATH_CFG_RESET}};
      preset_count_q <= '0;
      preset_load_q  <= '0;
    end else if (cfg_valid) begin
      paths_q <= cfg_paths;
      for (int p = 0; p < N_PATHS; p++) begin
        preset_count_q[p] <= cfg_paths[p].preset_count;
        for (int n = 0; n < NOTCHES; n++) begin
          preset_load_q[p][n] <= !open_q || cfg_paths[p].preset_count[n] != preset_count_q[p][n];
        end
      end
    end else begin
      preset_load_q <= '0;
    end
  end

  // sample routing
  assign l1_take  = l1_valid && open_q;
  assign e5_take  = e5_valid && open_q && !mode_change;
  assign e5_upper = mode_q == E5_SIDEBAND && e5_sb;

  // conditioning chains, E5 or E5L on path 0 of the E5 chain and E5U on path 1
  rb_intake_chain #(
      .PATHS (1),
      .PATH_W(1)
  ) u_l1_chain (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (1'b0),
      .path_off   (1'b0),
      .cfg        (paths_q[PATH_L1]),
      .preset_load(preset_load_q[PATH_L1]),
      .in_valid   (l1_take),
      .in_path    (1'b0),
      .in_sample  ({l1_q, l1_i}),
      .out_valid  (l1_out_valid),
      .out_path   (l1_out_path),
      .out_sample (l1_out_sample),
      .status     (chain_status[PATH_L1])
  );

  rb_intake_chain #(
      .PATHS (E5Paths),
      .PATH_W(1)
  ) u_e5_chain (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (mode_change),
      .path_off   ({mode_q != E5_SIDEBAND, 1'b0}),
      .cfg        (paths_q[PATH_E5B:PATH_E5A]),
      .preset_load(preset_load_q[PATH_E5B:PATH_E5A]),
      .in_valid   (e5_take),
      .in_path    (e5_upper),
      .in_sample  ({e5_q, e5_i}),
      .out_valid  (e5_out_valid),
      .out_path   (e5_out_path),
      .out_sample (e5_out_sample),
      .status     (chain_status[PATH_E5B:PATH_E5A])
  );

  assign agc_l1_gain  = chain_status[PATH_L1].gain;
  assign agc_e5a_gain = chain_status[PATH_E5A].gain;
  assign agc_e5b_gain = chain_status[PATH_E5B].gain;

  // samples leave the chains CHAIN_LATENCY cycles after the port, so the stamp
  // is taken back to the tick of their port cycle.
  assign chain_tick   = tick_q - TICK_W'(CHAIN_LATENCY);

  rb_intake_pack u_l1_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (1'b0),
      .sample_valid (l1_out_valid),
      .sample       (l1_out_sample),
      .tick         (chain_tick),
      .group_done   (l1_done),
      .group_samples(l1_samples),
      .group_tick   (l1_first_tick)
  );

  rb_intake_pack u_e5a_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (mode_change),
      .sample_valid (e5_out_valid && !e5_out_path),
      .sample       (e5_out_sample),
      .tick         (chain_tick),
      .group_done   (e5a_done),
      .group_samples(e5a_samples),
      .group_tick   (e5a_first_tick)
  );

  rb_intake_pack u_e5b_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (mode_change),
      .sample_valid (e5_out_valid && e5_out_path),
      .sample       (e5_out_sample),
      .tick         (chain_tick),
      .group_done   (e5b_done),
      .group_samples(e5b_samples),
      .group_tick   (e5b_first_tick)
  );

  // holding registers
  assign l1_hold_free = !l1_hold_q || l1_w_ready;
  assign e5_hold_free = !e5_hold_q || e5_w_ready;
  assign l1_lost = l1_done && !l1_hold_free;
  assign e5a_lost = e5a_done && !e5_hold_free;
  assign e5b_lost = e5b_done && !e5_hold_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1_hold_q <= 1'b0;
    end else if (l1_done && l1_hold_free) begin
      l1_hold_q <= 1'b1;
    end else if (l1_w_ready) begin
      l1_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_done && l1_hold_free) begin
      l1_group_q.restart <= l1_pending_q;
      l1_group_q.stream  <= STREAM_L1;
      l1_group_q.tick    <= l1_first_tick;
      l1_group_q.samples <= l1_samples;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e5_hold_q <= 1'b0;
    end else if ((e5a_done || e5b_done) && e5_hold_free) begin
      e5_hold_q <= 1'b1;
    end else if (e5_w_ready) begin
      e5_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (e5a_done && e5_hold_free) begin
      e5_group_q.restart <= e5a_pending_q;
      e5_group_q.stream  <= mode_q == E5_SIDEBAND ? STREAM_E5L : STREAM_E5;
      e5_group_q.tick    <= e5a_first_tick;
      e5_group_q.samples <= e5a_samples;
    end else if (e5b_done && e5_hold_free) begin
      e5_group_q.restart <= e5b_pending_q;
      e5_group_q.stream  <= STREAM_E5U;
      e5_group_q.tick    <= e5b_first_tick;
      e5_group_q.samples <= e5b_samples;
    end
  end

  assign l1_w_valid = l1_hold_q;
  assign l1_w_group = l1_group_q;
  assign e5_w_valid = e5_hold_q;
  assign e5_w_group = e5_group_q;

  // restart marks
  always_ff @(posedge clk) begin
    if (!rst_n || l1_lost) begin
      l1_pending_q <= 1'b1;
    end else if (l1_done) begin
      l1_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || mode_change || e5a_lost) begin
      e5a_pending_q <= 1'b1;
    end else if (e5a_done) begin
      e5a_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || mode_change || e5b_lost) begin
      e5b_pending_q <= 1'b1;
    end else if (e5b_done) begin
      e5b_pending_q <= 1'b0;
    end
  end

  // discarded samples
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1_drops_q <= '0;
    end else if (l1_valid && !open_q) begin
      l1_drops_q <= l1_drops_q + COUNT_W'(1);
    end else if (l1_lost) begin
      l1_drops_q <= l1_drops_q + COUNT_W'(GROUP_SAMPLES);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e5_drops_q <= '0;
    end else if (e5_valid && !open_q) begin
      e5_drops_q <= e5_drops_q + COUNT_W'(1);
    end else if (e5a_lost || e5b_lost) begin
      e5_drops_q <= e5_drops_q + COUNT_W'(GROUP_SAMPLES);
    end
  end

  // status word, reloaded each time the crossing takes it so that it never
  // changes while the crossing holds it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_open     <= 1'b0;
      status_tag      <= '0;
      status_mode     <= E5_FULL_BAND;
      status_l1_drops <= '0;
      status_e5_drops <= '0;
    end else if (status_ready) begin
      status_open     <= open_q;
      status_tag      <= tag_q;
      status_mode     <= mode_q;
      status_l1_drops <= l1_drops_q;
      status_e5_drops <= e5_drops_q;
    end
  end

  assign status_valid = rst_n;

  // the crossing samples the conditioning status in the cycle it takes the
  // word, which is a snapshot of one cycle, so it needs no register here.
  assign status_paths = chain_status;

endmodule
