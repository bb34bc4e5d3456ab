module rb_sync_remainder #(
    parameter int unsigned VALUE_W   = 6,
    parameter int unsigned MODULUS_W = 6
) (
    input  logic [MODULUS_W-1:0] rest_in,
    input  logic [  VALUE_W-1:0] value,
    input  logic [MODULUS_W-1:0] modulus,
    output logic [MODULUS_W-1:0] rest
);

  // restoring remainder of {rest_in, value} by modulus, one value bit a step;
  // rest_in must be below the modulus and the modulus above 0
  logic [VALUE_W:0][MODULUS_W:0] partial;

  assign partial[VALUE_W] = {1'b0, rest_in};

  for (genvar step = VALUE_W - 1; step >= 0; step--) begin : g_step
    logic [MODULUS_W:0] shifted;

    assign shifted = {partial[step+1][MODULUS_W-1:0], value[step]};
    assign partial[step] = shifted >= {1'b0, modulus} ? shifted - {1'b0, modulus} : shifted;
  end

  assign rest = partial[0][MODULUS_W-1:0];

endmodule
