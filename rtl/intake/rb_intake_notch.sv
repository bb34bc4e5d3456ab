module rb_intake_notch
  import rb_intake_pkg::*;
#(
    parameter int unsigned PATHS  = 1,
    parameter int unsigned PATH_W = 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             clear,
    input logic [PATHS-1:0]                 enable,
    input logic [PATHS-1:0]                 freeze,
    input logic [PATHS-1:0][NOTCH_MU_W-1:0] mu,
    input logic [PATHS-1:0][ NOTCH_R_W-1:0] radius,
    input logic [PATHS-1:0][       Z_W-1:0] preset_re,
    input logic [PATHS-1:0][       Z_W-1:0] preset_im,
    input logic [PATHS-1:0]                 preset_load,

    input logic                     in_valid,
    input logic        [PATH_W-1:0] in_path,
    input logic signed [WORK_W-1:0] in_i,
    input logic signed [WORK_W-1:0] in_q,
    input logic                     in_blank,

    output logic                     out_valid,
    output logic        [PATH_W-1:0] out_path,
    output logic signed [WORK_W-1:0] out_i,
    output logic signed [WORK_W-1:0] out_q,
    output logic                     out_blank,

    output logic [PATHS-1:0][Z_W-1:0] z_re,
    output logic [PATHS-1:0][Z_W-1:0] z_im
);

  localparam int unsigned ProductWidth = 2 * WORK_W;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned WideWidth = SumWidth + 3;
  localparam int unsigned ShiftW = 5;

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [WideWidth-1:0] wide_t;

  typedef struct packed {
    work_t z_re;
    work_t z_im;
    work_t s_re;
    work_t s_im;
    work_t s2_re;
    work_t s2_im;
    work_t y1_re;
    work_t y1_im;
  } state_t;

  state_t state_q[PATHS];
  state_t state;
  state_t next;
  logic path_enable;
  logic path_freeze;
  logic [NOTCH_MU_W-1:0] path_mu;
  logic [NOTCH_R_W-1:0] path_radius;

  logic signed [SumWidth-1:0] product_re;
  logic signed [SumWidth-1:0] product_im;
  logic signed [SumWidth-1:0] gradient_re;
  logic signed [SumWidth-1:0] gradient_im;
  work_t pole_re;
  work_t pole_im;
  work_t leak_re;
  work_t leak_im;
  work_t filtered_re;
  work_t filtered_im;

  function automatic wide_t round_shift(input wide_t value, input logic [ShiftW-1:0] shift);
    wide_t half;
    half = shift == '0 ? '0 : wide_t'(1) <<< (shift - 5'd1);
    return (value + half) >>> shift;
  endfunction

  function automatic work_t saturate(input wide_t value);
    wide_t high;
    wide_t low;
    high = wide_t'(2 ** (WORK_W - 1) - 1);
    low  = -wide_t'(2 ** (WORK_W - 1));
    if (value > high) return work_t'(high);
    if (value < low) return work_t'(low);
    return work_t'(value);
  endfunction

  // path select
  always_comb begin
    state = '0;
    path_enable = 1'b0;
    path_freeze = 1'b0;
    path_mu = '0;
    path_radius = '0;
    for (int p = 0; p < PATHS; p++) begin
      if (in_path == PATH_W'(p)) begin
        state = state_q[p];
        path_enable = enable[p];
        path_freeze = freeze[p];
        path_mu = mu[p];
        path_radius = radius[p];
      end
    end
  end

  // pole product z s and gradient y1 conj(s2), one multiplication deep
  assign product_re = SumWidth'(state.z_re * state.s_re) - SumWidth'(state.z_im * state.s_im);
  assign product_im = SumWidth'(state.z_re * state.s_im) + SumWidth'(state.z_im * state.s_re);
  assign gradient_re = SumWidth'(state.y1_re * state.s2_re) + SumWidth'(state.y1_im * state.s2_im);
  assign gradient_im = SumWidth'(state.y1_im * state.s2_re) - SumWidth'(state.y1_re * state.s2_im);

  assign pole_re = saturate(round_shift(wide_t'(product_re), ShiftW'(Z_FRAC)));
  assign pole_im = saturate(round_shift(wide_t'(product_im), ShiftW'(Z_FRAC)));
  assign leak_re = saturate(
      round_shift(wide_t'(product_re), ShiftW'(Z_FRAC + 1) + ShiftW'(path_radius))
  );
  assign leak_im = saturate(
      round_shift(wide_t'(product_im), ShiftW'(Z_FRAC + 1) + ShiftW'(path_radius))
  );
  assign filtered_re = saturate(wide_t'(in_i) - wide_t'(leak_re));
  assign filtered_im = saturate(wide_t'(in_q) - wide_t'(leak_im));

  always_comb begin
    next = state;
    if (!path_freeze) begin
      next.z_re = saturate(wide_t'(state.z_re) + round_shift(wide_t'(gradient_re), path_mu));
      next.z_im = saturate(wide_t'(state.z_im) + round_shift(wide_t'(gradient_im), path_mu));
    end
    next.s2_re = state.s_re;
    next.s2_im = state.s_im;
    next.s_re  = saturate(wide_t'(in_i) + wide_t'(pole_re) - wide_t'(leak_re));
    next.s_im  = saturate(wide_t'(in_q) + wide_t'(pole_im) - wide_t'(leak_im));
    next.y1_re = filtered_re;
    next.y1_im = filtered_im;
  end

  // per-path state
  for (genvar p = 0; p < PATHS; p++) begin : g_path
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q[p] <= '{z_re: Z_PRESET_RESET, default: '0};
      end else if (clear || !enable[p]) begin
        state_q[p] <= '{z_re: preset_re[p], z_im: preset_im[p], default: '0};
      end else begin
        if (in_valid && in_path == PATH_W'(p)) state_q[p] <= next;
        if (preset_load[p]) begin
          state_q[p].z_re <= preset_re[p];
          state_q[p].z_im <= preset_im[p];
        end
      end
    end

    assign z_re[p] = state_q[p].z_re;
    assign z_im[p] = state_q[p].z_im;
  end

  // filtered sample
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_path <= in_path;
      out_i    <= path_enable ? filtered_re : in_i;
      out_q    <= path_enable ? filtered_im : in_q;
      out_blank <= in_blank;
    end
  end

endmodule
