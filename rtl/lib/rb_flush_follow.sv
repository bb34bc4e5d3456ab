module rb_flush_follow #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic lead_req,
    output logic follow_ack,
    output logic open,
    output logic clear
);

  // bit 0 is the acknowledge seen by the lead, so it comes from a flop
  typedef enum logic [1:0] {
    FOLLOW_CLOSED      = 2'b00,
    FOLLOW_ACKNOWLEDGE = 2'b01,
    FOLLOW_RUN         = 2'b10
  } follow_state_e;

  follow_state_e state_q;
  follow_state_e state_d;
  logic req_sync;

  rb_sync_bit #(
      .STAGES(STAGES)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (lead_req),
      .q    (req_sync)
  );

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FOLLOW_CLOSED:      if (req_sync) state_d = FOLLOW_ACKNOWLEDGE;
      FOLLOW_ACKNOWLEDGE: if (!req_sync) state_d = FOLLOW_RUN;
      FOLLOW_RUN:         if (req_sync) state_d = FOLLOW_ACKNOWLEDGE;
      default:            state_d = FOLLOW_CLOSED;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FOLLOW_CLOSED;
    end else begin
      state_q <= state_d;
    end
  end

  assign follow_ack = state_q[0];
  assign clear = (state_q == FOLLOW_ACKNOWLEDGE);
  assign open = rst_n && !req_sync && (state_q == FOLLOW_RUN);

endmodule
