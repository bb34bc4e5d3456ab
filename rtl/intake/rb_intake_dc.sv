module rb_intake_dc
  import rb_pkg::*;
  import rb_intake_pkg::*;
#(
    parameter int unsigned PATHS  = 1,
    parameter int unsigned PATH_W = 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             clear,
    input logic [PATHS-1:0][DC_SHIFT_W-1:0] dc_shift,

    input logic                  in_valid,
    input logic     [PATH_W-1:0] in_path,
    input csample_t              in_sample,

    output logic                     out_valid,
    output logic        [PATH_W-1:0] out_path,
    output logic signed [WORK_W-1:0] out_i,
    output logic signed [WORK_W-1:0] out_q,

    output logic [PATHS-1:0][DC_READ_W-1:0] dc_i,
    output logic [PATHS-1:0][DC_READ_W-1:0] dc_q
);

  localparam int unsigned OutShift = DC_FRAC - WORK_FRAC;

  logic signed [DC_W-1:0] mean_i_q[PATHS];
  logic signed [DC_W-1:0] mean_q_q[PATHS];
  logic signed [LEVEL_W-1:0] level_i;
  logic signed [LEVEL_W-1:0] level_q;
  logic signed [DC_W-1:0] mean_i;
  logic signed [DC_W-1:0] mean_q;

  assign level_i = {in_sample.i, 1'b1};
  assign level_q = {in_sample.q, 1'b1};

  // state of the sample's path
  always_comb begin
    mean_i = '0;
    mean_q = '0;
    for (int p = 0; p < PATHS; p++) begin
      if (in_path == PATH_W'(p)) begin
        mean_i = mean_i_q[p];
        mean_q = mean_q_q[p];
      end
    end
  end

  function automatic logic signed [DC_W-1:0] dc_step(input logic signed [LEVEL_W-1:0] level,
                                                     input logic signed [DC_W-1:0] mean,
                                                     input logic [DC_SHIFT_W-1:0] shift);
    logic signed [DC_W-1:0] target;
    logic signed [DC_W-1:0] error;
    target = DC_W'(level) <<< DC_FRAC;
    error  = target - mean;
    return mean + (error >>> shift);
  endfunction

  function automatic logic signed [WORK_W-1:0] dc_out(input logic signed [LEVEL_W-1:0] level,
                                                      input logic signed [DC_W-1:0] mean);
    logic signed [DC_W-1:0] rounded;
    rounded = (mean + DC_W'(1 << (OutShift - 1))) >>> OutShift;
    return WORK_W'((DC_W'(level) <<< WORK_FRAC) - rounded);
  endfunction

  // the estimate stays within 15 levels, so the readback fits 16 bits
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [DC_READ_W-1:0] dc_read(input logic signed [DC_W-1:0] mean);
    logic signed [DC_W-1:0] rounded;
    rounded = (mean + DC_W'(1 << (DC_READ_SHIFT - 1))) >>> DC_READ_SHIFT;
    return DC_READ_W'(rounded);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // estimates
  for (genvar p = 0; p < PATHS; p++) begin : g_path
    always_ff @(posedge clk) begin
      if (!rst_n || clear || dc_shift[p] == '0) begin
        mean_i_q[p] <= '0;
        mean_q_q[p] <= '0;
      end else if (in_valid && in_path == PATH_W'(p)) begin
        mean_i_q[p] <= dc_step(level_i, mean_i_q[p], dc_shift[p]);
        mean_q_q[p] <= dc_step(level_q, mean_q_q[p], dc_shift[p]);
      end
    end

    assign dc_i[p] = dc_read(mean_i_q[p]);
    assign dc_q[p] = dc_read(mean_q_q[p]);
  end

  // corrected sample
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
      out_i    <= dc_out(level_i, mean_i);
      out_q    <= dc_out(level_q, mean_q);
    end
  end

endmodule
