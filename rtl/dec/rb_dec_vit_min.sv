module rb_dec_vit_min
  import rb_dec_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic                               in_final,
    input  logic [VIT_STATES*VIT_METRIC_W-1:0] in_metrics,
    output logic                               out_valid,
    output logic                               out_final,
    output logic [           VIT_METRIC_W-1:0] out_metric,
    output logic [            VIT_STATE_W-1:0] out_state
);

  localparam int unsigned Levels = VIT_STATE_W;

  // one comparison level per stage, the lower state kept on a tie
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Entries = VIT_STATES >> (level + 1);

    logic                    valid_q;
    logic                    final_q;
    logic [VIT_METRIC_W-1:0] value_q     [Entries];
    logic [ VIT_STATE_W-1:0] state_q     [Entries];
    logic                    prior_valid;
    logic                    prior_final;
    logic [VIT_METRIC_W-1:0] lower_value [Entries];
    logic [VIT_METRIC_W-1:0] upper_value [Entries];
    logic [ VIT_STATE_W-1:0] lower_state [Entries];
    logic [ VIT_STATE_W-1:0] upper_state [Entries];

    if (level == 0) begin : g_first
      assign prior_valid = in_valid;
      assign prior_final = in_final;
      for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
        assign lower_value[entry] = in_metrics[2*entry*VIT_METRIC_W+:VIT_METRIC_W];
        assign upper_value[entry] = in_metrics[(2*entry+1)*VIT_METRIC_W+:VIT_METRIC_W];
        assign lower_state[entry] = VIT_STATE_W'(2 * entry);
        assign upper_state[entry] = VIT_STATE_W'(2 * entry + 1);
      end
    end else begin : g_next
      assign prior_valid = g_level[level-1].valid_q;
      assign prior_final = g_level[level-1].final_q;
      for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
        assign lower_value[entry] = g_level[level-1].value_q[2*entry];
        assign upper_value[entry] = g_level[level-1].value_q[2*entry+1];
        assign lower_state[entry] = g_level[level-1].state_q[2*entry];
        assign upper_state[entry] = g_level[level-1].state_q[2*entry+1];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= prior_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (prior_valid) begin
        final_q <= prior_final;
        for (int entry = 0; entry < Entries; entry++) begin
          if (upper_value[entry] < lower_value[entry]) begin
            value_q[entry] <= upper_value[entry];
            state_q[entry] <= upper_state[entry];
          end else begin
            value_q[entry] <= lower_value[entry];
            state_q[entry] <= lower_state[entry];
          end
        end
      end
    end
  end

  assign out_valid  = g_level[Levels-1].valid_q;
  assign out_final  = g_level[Levels-1].final_q;
  assign out_metric = g_level[Levels-1].value_q[0];
  assign out_state  = g_level[Levels-1].state_q[0];

endmodule
