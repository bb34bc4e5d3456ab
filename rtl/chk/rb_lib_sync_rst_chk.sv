module rb_lib_sync_rst_chk #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_in_n,
    input logic rst_n
);

  // the checker samples the asynchronous pin at clock edges on purpose
  // verilator lint_off SYNCASYNCNET

  // both chains hold arbitrary values until the pin has been low once
  int edges_since_pin;

  initial edges_since_pin = 0;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) edges_since_pin <= 1;
    else if (edges_since_pin != 0) edges_since_pin <= edges_since_pin + 1;
  end

  // released only after the pin has been high for STAGES edges
  for (genvar delay = 1; delay <= STAGES; delay++) begin : g_release
    a_release_late :
    assert property (@(posedge clk) edges_since_pin > 2 * STAGES && $rose(
        rst_n
    ) |-> $past(
        rst_in_n, delay
    ));
  end

  a_release_synchronous :
  assert property (@(posedge clk) !rst_in_n |=> ##[0:STAGES] !rst_n);

  // verilator lint_on SYNCASYNCNET

endmodule
