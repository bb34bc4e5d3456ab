module rb_ring_arb #(
    parameter int unsigned LANES = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             write_busy,
    input  logic [LANES-1:0] lane_req,
    input  logic             snap_req,
    output logic [LANES-1:0] lane_grant,
    output logic             snap_grant
);

  localparam int unsigned LaneWidth = LANES > 1 ? $clog2(LANES) : 1;

  logic [LaneWidth-1:0] next_q;
  logic [LaneWidth-1:0] granted;
  logic found;

  // requests padded to every code of the lane index, so that no read passes the end
  localparam int unsigned LaneSlots = 1 << LaneWidth;
  logic [LaneSlots-1:0] lane_req_pad;

  assign lane_req_pad = LaneSlots'(lane_req);

  // round robin
  always_comb begin
    lane_grant = '0;
    granted = next_q;
    found = 1'b0;
    for (int offset = 0; offset < int'(LANES); offset++) begin
      int unsigned lane;
      logic [LaneWidth-1:0] index;
      lane = int'(next_q) + offset;
      if (lane >= LANES) lane = lane - LANES;
      index = LaneWidth'(lane);
      if (!found && lane_req_pad[index]) begin
        found   = 1'b1;
        granted = index;
      end
    end
    if (found && !write_busy) lane_grant[granted] = 1'b1;
  end

  assign snap_grant = snap_req && !found && !write_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (found && !write_busy) begin
      next_q <= (int'(granted) == int'(LANES) - 1) ? '0 : granted + LaneWidth'(1);
    end
  end

endmodule
