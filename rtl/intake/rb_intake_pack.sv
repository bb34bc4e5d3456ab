module rb_intake_pack
  import rb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    input  logic                   sample_valid,
    input  csample_t               sample,
    input  logic     [ TICK_W-1:0] tick,
    output logic                   group_done,
    output logic     [GROUP_W-1:0] group_samples,
    output logic     [ TICK_W-1:0] group_tick
);

  localparam int unsigned CountWidth = $clog2(GROUP_SAMPLES);

  logic [CountWidth-1:0] count_q;
  logic [GROUP_W-CSAMPLE_W-1:0] data_q;
  logic [TICK_W-1:0] first_tick_q;
  logic last_sample;

  assign last_sample = count_q == CountWidth'(GROUP_SAMPLES - 1);
  assign group_done = sample_valid && !flush && last_sample;
  assign group_samples = {sample, data_q};
  assign group_tick = first_tick_q;

  // sample count
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      count_q <= '0;
    end else if (sample_valid) begin
      count_q <= count_q + CountWidth'(1);
    end
  end

  // sample store
  always_ff @(posedge clk) begin
    if (sample_valid && !flush && !last_sample) begin
      data_q[CSAMPLE_W*count_q+:CSAMPLE_W] <= sample;
      if (count_q == '0) first_tick_q <= tick;
    end
  end

endmodule
