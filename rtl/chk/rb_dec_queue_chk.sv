module rb_dec_queue_chk #(
    parameter int unsigned JOBS = 128
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  enq_valid,
    input logic                  accept,
    input logic                  full,
    input logic [$clog2(JOBS):0] count,
    input logic [      JOBS-1:0] used,
    input logic [      JOBS-1:0] dead,
    input logic [      JOBS-1:0] stale,
    input logic [      JOBS-1:0] hit,
    input logic                  copy_hit,
    input logic                  head_dead,
    input logic                  head_stale,
    input logic                  loaded,
    input logic                  read_pending,
    input logic                  pop,
    input logic                  drop_stale,
    input logic                  copy_flushed,
    input logic                  copy_valid,
    input logic                  job_valid,
    input logic                  job_ready,
    input logic                  job_abort,
    input logic                  job_copied
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // queue
  a_count_bound :
  assert property (count <= ($clog2(JOBS) + 1)'(JOBS));

  a_count_used :
  assert property (int'(count) == $countones(used));

  a_full_refused :
  assert property (enq_valid && full |-> !accept);

  a_pop_used :
  assert property (pop |-> count != '0);

  a_offer_loaded :
  assert property (job_valid |-> loaded && !read_pending);

  // an offered job is neither overwritten nor flushed
  a_offer_live :
  assert property (job_valid |-> !head_dead && !head_stale);

  // job handshake: one job in copy, and its end or abort only while it is
  a_one_in_copy :
  assert property (job_valid |-> !copy_valid);

  a_copied_in_copy :
  assert property (job_copied |-> copy_valid);

  a_abort_in_copy :
  assert property (job_abort |-> copy_valid && !job_copied);

  a_abort_ends_copy :
  assert property (job_abort |=> !copy_valid);

  a_take_starts_copy :
  assert property (job_valid && job_ready |=> copy_valid);

  // region protection: one frame at most per symbol write, and only a live one
  a_one_hit :
  assert property ($onehot0({hit, copy_hit}));

  a_hit_live :
  assert property ((hit & (dead | stale | ~used)) == '0);

  a_flush_events :
  assert property (!(drop_stale && copy_flushed));

  c_take :
  cover property (job_valid && job_ready);

  c_abort :
  cover property (job_abort);

  c_stale_drop :
  cover property (drop_stale);

  c_full :
  cover property (full);

endmodule
