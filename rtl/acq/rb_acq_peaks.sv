module rb_acq_peaks
  import rb_acq_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              offer_valid,
    input  peak_t             offer,
    output peak_t [PEAKS-1:0] peaks
);

  // offers come at most every second cycle, so the compare of one offer
  // always sees the list after the insertion of the one before
  peak_t list_q[PEAKS];
  peak_t offer_q;
  logic offer_valid_q;
  logic [PEAKS-1:0] above_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      offer_valid_q <= 1'b0;
    end else begin
      offer_valid_q <= offer_valid && offer.power != '0;
    end
  end

  always_ff @(posedge clk) begin
    offer_q <= offer;
    for (int index = 0; index < int'(PEAKS); index++) begin
      above_q[index] <= !list_q[index].valid || offer.power > list_q[index].power;
    end
  end

  // sorted insertion
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int index = 0; index < int'(PEAKS); index++) list_q[index] <= '0;
    end else if (offer_valid_q) begin
      if (above_q[0]) list_q[0] <= offer_q;
      for (int index = 1; index < int'(PEAKS); index++) begin
        if (above_q[index]) list_q[index] <= above_q[index-1] ? list_q[index-1] : offer_q;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < int'(PEAKS); index++) peaks[index] = list_q[index];
  end

endmodule
