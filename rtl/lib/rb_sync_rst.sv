module rb_sync_rst #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_n
);

  logic [STAGES-1:0] catch_q;

  // the pin clears the first chain at once so that a pulse shorter than a
  // clock period is still seen, and the second chain makes the assertion
  // edge synchronous as well, because the domain uses rst_n as a data input
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      catch_q <= '0;
    end else begin
      catch_q <= {catch_q[STAGES-2:0], 1'b1};
    end
  end

  rb_sync_bit #(
      .STAGES(STAGES)
  ) u_assert_sync (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (catch_q[STAGES-1]),
      .q    (rst_n)
  );

endmodule
