module rb_cover_sched (
    input logic clk,
    input logic rst_n,
    input logic commit_in_flight,
    input logic start_in_flight,
    input logic stop_in_flight
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // command accepted for a channel whose chunk is in a lane
  c_commit_in_flight :
  cover property (commit_in_flight);
  c_restart_in_flight :
  cover property (start_in_flight);
  c_stop_in_flight :
  cover property (stop_in_flight);

endmodule
