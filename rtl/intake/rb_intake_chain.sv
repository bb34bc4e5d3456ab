module rb_intake_chain
  import rb_pkg::*;
  import rb_intake_pkg::*;
#(
    parameter int unsigned PATHS  = 1,
    parameter int unsigned PATH_W = 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear,
    input logic      [PATHS-1:0]              path_off,
    input path_cfg_t [PATHS-1:0]              cfg,
    input logic      [PATHS-1:0][NOTCHES-1:0] preset_load,

    input logic                  in_valid,
    input logic     [PATH_W-1:0] in_path,
    input csample_t              in_sample,

    output logic                  out_valid,
    output logic     [PATH_W-1:0] out_path,
    output csample_t              out_sample,

    output path_status_t [PATHS-1:0] status
);

  localparam int unsigned Stages = NOTCHES + 1;
  localparam logic [SAMPLE_W-1:0] BlankHigh = '0;
  localparam logic [SAMPLE_W-1:0] BlankLow = '1;

  logic port_valid_q;
  logic [PATH_W-1:0] port_path_q;
  csample_t port_sample_q;

  logic [PATHS-1:0][DC_SHIFT_W-1:0] dc_shift;
  logic [PATHS-1:0][DC_READ_W-1:0] dc_i;
  logic [PATHS-1:0][DC_READ_W-1:0] dc_q;
  logic [PATHS-1:0] blank_en;
  logic [PATHS-1:0][BLANK_THRESHOLD_W-1:0] blank_threshold;
  logic [PATHS-1:0][BLANK_HOLD_W-1:0] blank_hold;
  logic [PATHS-1:0][BLANKED_W-1:0] blanked;

  logic [Stages:0] stage_valid;
  logic [Stages:0][PATH_W-1:0] stage_path;
  logic signed [Stages:0][WORK_W-1:0] stage_i;
  logic signed [Stages:0][WORK_W-1:0] stage_q;
  logic [Stages:1] stage_blank;
  logic [PATHS-1:0] blank_phase_q;
  logic requant_phase;
  csample_t requant_sample;

  logic [NOTCHES-1:0][PATHS-1:0][Z_W-1:0] z_re;
  logic [NOTCHES-1:0][PATHS-1:0][Z_W-1:0] z_im;

  logic [PATHS-1:0] agc_en;
  logic [PATHS-1:0][AGC_WINDOW_W-1:0] agc_window;
  logic [PATHS-1:0][AGC_BIN_W-1:0] agc_bin;
  logic [PATHS-1:0][AGC_SHIFT_W-1:0] agc_shift;
  logic [PATHS-1:0][GAIN_W-1:0] agc_preset;
  logic [PATHS-1:0][AGC_TARGET_W-1:0] agc_target;
  logic [PATHS-1:0][HIST_BINS-1:0][BIN_W-1:0] hist;
  logic [PATHS-1:0][WINDOWS_W-1:0] windows;
  logic [PATHS-1:0][GAIN_W-1:0] gain;

  logic [REQUANT_SHIFT_W-1:0] requant_shift;
  logic [REQUANT_DROP_W-1:0] requant_drop;

  for (genvar p = 0; p < PATHS; p++) begin : g_cfg
    assign dc_shift[p] = cfg[p].dc_shift;
    assign blank_en[p] = cfg[p].blank_en;
    assign blank_threshold[p] = cfg[p].blank_threshold;
    assign blank_hold[p] = cfg[p].blank_hold;
    assign agc_en[p] = cfg[p].agc_en;
    assign agc_window[p] = cfg[p].agc_window;
    assign agc_bin[p] = cfg[p].agc_bin;
    assign agc_shift[p] = cfg[p].agc_shift;
    assign agc_preset[p] = cfg[p].agc_preset;
    assign agc_target[p] = cfg[p].agc_target;
  end

  // port register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      port_valid_q <= 1'b0;
    end else begin
      port_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      port_path_q   <= in_path;
      port_sample_q <= in_sample;
    end
  end

  // DC removal
  rb_intake_dc #(
      .PATHS (PATHS),
      .PATH_W(PATH_W)
  ) u_dc (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .dc_shift (dc_shift),
      .in_valid (port_valid_q),
      .in_path  (port_path_q),
      .in_sample(port_sample_q),
      .out_valid(stage_valid[0]),
      .out_path (stage_path[0]),
      .out_i    (stage_i[0]),
      .out_q    (stage_q[0]),
      .dc_i     (dc_i),
      .dc_q     (dc_q)
  );

  // pulse blanker
  rb_intake_blank #(
      .PATHS (PATHS),
      .PATH_W(PATH_W)
  ) u_blank (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .enable   (blank_en),
      .threshold(blank_threshold),
      .hold     (blank_hold),
      .in_valid (stage_valid[0]),
      .in_path  (stage_path[0]),
      .in_i     (stage_i[0]),
      .in_q     (stage_q[0]),
      .out_valid(stage_valid[1]),
      .out_path (stage_path[1]),
      .out_i    (stage_i[1]),
      .out_q    (stage_q[1]),
      .out_blank(stage_blank[1]),
      .blanked  (blanked)
  );

  // notch filters
  for (genvar n = 0; n < NOTCHES; n++) begin : g_notch
    logic [PATHS-1:0] enable;
    logic [PATHS-1:0] freeze;
    logic [PATHS-1:0][NOTCH_MU_W-1:0] mu;
    logic [PATHS-1:0][NOTCH_R_W-1:0] radius;
    logic [PATHS-1:0][Z_W-1:0] preset_re;
    logic [PATHS-1:0][Z_W-1:0] preset_im;
    logic [PATHS-1:0] load;

    for (genvar p = 0; p < PATHS; p++) begin : g_cfg
      assign enable[p] = cfg[p].notch_en[n];
      assign freeze[p] = cfg[p].notch_freeze[n];
      assign mu[p] = cfg[p].notch_mu[n];
      assign radius[p] = cfg[p].notch_r[n];
      assign preset_re[p] = cfg[p].preset_re[n];
      assign preset_im[p] = cfg[p].preset_im[n];
      assign load[p] = preset_load[p][n];
    end

    rb_intake_notch #(
        .PATHS (PATHS),
        .PATH_W(PATH_W)
    ) u_notch (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear),
        .enable     (enable),
        .freeze     (freeze),
        .mu         (mu),
        .radius     (radius),
        .preset_re  (preset_re),
        .preset_im  (preset_im),
        .preset_load(load),
        .in_valid   (stage_valid[n+1]),
        .in_path    (stage_path[n+1]),
        .in_i       (stage_i[n+1]),
        .in_q       (stage_q[n+1]),
        .in_blank   (stage_blank[n+1]),
        .out_valid  (stage_valid[n+2]),
        .out_path   (stage_path[n+2]),
        .out_i      (stage_i[n+2]),
        .out_q      (stage_q[n+2]),
        .out_blank  (stage_blank[n+2]),
        .z_re       (z_re[n]),
        .z_im       (z_im[n])
    );
  end

  // requantizer
  always_comb begin
    requant_shift = '0;
    requant_phase = 1'b0;
    for (int p = 0; p < PATHS; p++) begin
      if (stage_path[Stages] == PATH_W'(p)) begin
        requant_shift = cfg[p].requant_shift;
        requant_phase = blank_phase_q[p];
      end
    end
  end

  assign requant_drop = REQUANT_DROP_W'(WORK_FRAC + 1) - REQUANT_DROP_W'(requant_shift);

  function automatic logic [SAMPLE_W-1:0] requant(input logic signed [WORK_W-1:0] value,
                                                  input logic [REQUANT_DROP_W-1:0] drop);
    logic signed [WORK_W-1:0] code;
    code = value >>> drop;
    if (code > WORK_W'(2 ** (SAMPLE_W - 1) - 1)) return SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1);
    if (code < -WORK_W'(2 ** (SAMPLE_W - 1))) return SAMPLE_W'(2 ** (SAMPLE_W - 1));
    return SAMPLE_W'(code);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid[Stages];
    end
  end

  // The ring format has no zero level, so a blanked sample leaves as the two
  // smallest levels in turn (I +1 Q -1, then I -1 Q +1) to keep it zero-mean.
  always_comb begin
    if (stage_blank[Stages]) begin
      requant_sample.i = requant_phase ? BlankLow : BlankHigh;
      requant_sample.q = requant_phase ? BlankHigh : BlankLow;
    end else begin
      requant_sample.i = requant(stage_i[Stages], requant_drop);
      requant_sample.q = requant(stage_q[Stages], requant_drop);
    end
  end

  for (genvar p = 0; p < PATHS; p++) begin : g_blank_phase
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        blank_phase_q[p] <= 1'b0;
      end else if (stage_valid[Stages] && stage_blank[Stages] && stage_path[Stages] == PATH_W'(p)) begin
        blank_phase_q[p] <= !blank_phase_q[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[Stages]) begin
      out_path   <= stage_path[Stages];
      out_sample <= requant_sample;
    end
  end

  // AGC on the port codes
  rb_intake_agc #(
      .PATHS (PATHS),
      .PATH_W(PATH_W)
  ) u_agc (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .path_off (path_off),
      .enable   (agc_en),
      .window   (agc_window),
      .high_bin (agc_bin),
      .shift    (agc_shift),
      .preset   (agc_preset),
      .target   (agc_target),
      .in_valid (port_valid_q),
      .in_path  (port_path_q),
      .in_sample(port_sample_q),
      .hist     (hist),
      .windows  (windows),
      .gain     (gain)
  );

  // status
  for (genvar p = 0; p < PATHS; p++) begin : g_status
    assign status[p].hist = hist[p];
    assign status[p].windows = windows[p];
    assign status[p].gain = gain[p];
    assign status[p].blanked = blanked[p];
    assign status[p].dc_i = dc_i[p];
    assign status[p].dc_q = dc_q[p];
    for (genvar n = 0; n < NOTCHES; n++) begin : g_notch
      assign status[p].z_re[n] = z_re[n][p];
      assign status[p].z_im[n] = z_im[n][p];
    end
  end

endmodule
