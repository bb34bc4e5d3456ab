module rb_cover_lane
  import rb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  dump_fire,
    input logic [CHUNK_LOG2-1:0] dump_offset
);

  localparam logic [CHUNK_LOG2-1:0] LastGroup = CHUNK_LOG2'(CHUNK_SAMPLES - SAMPLES_PER_CYCLE);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // boundary position in the chunk
  c_boundary_last_group :
  cover property (dump_fire && dump_offset >= LastGroup);
  c_boundary_last_sample :
  cover property (dump_fire && dump_offset == '1);
  c_boundary_first_sample :
  cover property (dump_fire && dump_offset == '0);

endmodule
