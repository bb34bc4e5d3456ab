module rb_flush_lead #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic follow_rst_n,
    input  logic follow_ack,
    output logic lead_req,
    output logic open,
    output logic clear
);

  // bit 1 is the request seen by the follower, so it comes from a flop
  typedef enum logic [1:0] {
    LEAD_REQUEST = 2'b10,
    LEAD_CLEAR   = 2'b11,
    LEAD_RELEASE = 2'b01,
    LEAD_RUN     = 2'b00
  } lead_state_e;

  lead_state_e state_q;
  lead_state_e state_d;
  logic follow_up_n;
  logic ack_sync;
  logic take_ack;

  // a follower reset of any length keeps follow_up_n low until that side
  // has been out of reset for a few cycles, so no stale acknowledge is taken
  rb_sync_rst #(
      .STAGES(STAGES)
  ) u_follow_reset (
      .clk     (clk),
      .rst_in_n(follow_rst_n),
      .rst_n   (follow_up_n)
  );

  rb_sync_bit #(
      .STAGES(STAGES)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (follow_ack),
      .q    (ack_sync)
  );

  assign take_ack = (state_q == LEAD_REQUEST) && ack_sync;

  always_comb begin
    state_d = state_q;
    if (!follow_up_n) begin
      state_d = LEAD_REQUEST;
    end else begin
      unique case (state_q)
        LEAD_REQUEST: if (take_ack) state_d = LEAD_CLEAR;
        LEAD_CLEAR:   state_d = LEAD_RELEASE;
        LEAD_RELEASE: if (!ack_sync) state_d = LEAD_RUN;
        default:      state_d = LEAD_RUN;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LEAD_REQUEST;
    end else begin
      state_q <= state_d;
    end
  end

  // pointers are emptied a cycle before the request drops, so the follower
  // sees them empty by the time it sees the release
  assign lead_req = state_q[1];
  assign clear = take_ack || (state_q == LEAD_CLEAR);
  assign open = rst_n && follow_up_n && (state_q == LEAD_RUN);

endmodule
