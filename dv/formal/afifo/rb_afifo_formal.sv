module rb_afifo_formal (
    input logic wclk,
    input logic rclk,
    input logic w_want,
    input logic r_want
);

  localparam int Width = 8;

  // resets held for the first edges of each clock, then released for good
  logic [1:0] wrst_count = '0;
  logic [1:0] rrst_count = '0;
  logic wrst_n;
  logic rrst_n;
  assign wrst_n = wrst_count == 2'd3;
  assign rrst_n = rrst_count == 2'd3;
  always_ff @(posedge wclk) if (!wrst_n) wrst_count <= wrst_count + 2'd1;
  always_ff @(posedge rclk) if (!rrst_n) rrst_count <= rrst_count + 2'd1;

  // the writer sends its count, the reader expects its own
  logic [Width-1:0] written = '0;
  logic [Width-1:0] taken = '0;
  logic w_ready;
  logic r_valid;
  logic [Width-1:0] r_data;

  rb_afifo #(
      .WIDTH     (Width),
      .DEPTH_LOG2(2),
      .STAGES    (2)
  ) dut (
      .wclk   (wclk),
      .wrst_n (wrst_n),
      .w_valid(w_want),
      .w_ready(w_ready),
      .w_data (written),
      .rclk   (rclk),
      .rrst_n (rrst_n),
      .r_valid(r_valid),
      .r_ready(r_want),
      .r_data (r_data)
  );

  always_ff @(posedge wclk) if (wrst_n && w_want && w_ready) written <= written + 1'b1;

  // every word arrives once, in order, and never before it was written
  always_ff @(posedge rclk) begin
    if (rrst_n && r_valid && r_want) begin
      assert (r_data == taken);
      assert (taken != written);
      taken <= taken + 1'b1;
    end
  end

  always_comb assert (Width'(written - taken) <= 8'd4);

  // words do flow
  always_ff @(posedge rclk) if (rrst_n) cover (r_valid && r_want && taken == 8'd4);

endmodule
