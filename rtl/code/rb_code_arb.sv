module rb_code_arb #(
    parameter int REQUESTERS = 9
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  hold,
    input  logic [REQUESTERS-1:0] request,
    output logic [REQUESTERS-1:0] grant
);

  // the last requester is the acquisition port and only takes idle cycles
  localparam int Lanes = REQUESTERS - 1;

  logic [Lanes-1:0] lane_request;
  logic [Lanes-1:0] lane_grant;
  logic [Lanes-1:0] above_q;
  logic             lane_found;

  always_comb begin
    logic [Lanes-1:0] masked;

    lane_request = hold ? '0 : request[Lanes-1:0];
    masked = lane_request & above_q;
    lane_grant = '0;
    lane_found = 1'b0;

    for (int index = 0; index < Lanes; index++) begin
      if (masked[index] && !lane_found) begin
        lane_grant[index] = 1'b1;
        lane_found = 1'b1;
      end
    end

    for (int index = 0; index < Lanes; index++) begin
      if (lane_request[index] && !lane_found) begin
        lane_grant[index] = 1'b1;
        lane_found = 1'b1;
      end
    end
  end

  assign grant = {!hold && !lane_found && request[Lanes], lane_grant};

  // round robin pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_q <= '1;
    end else if (lane_found) begin
      above_q <= ~(lane_grant | (lane_grant - Lanes'(1)));
    end
  end

endmodule
