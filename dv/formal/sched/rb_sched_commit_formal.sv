// verilator lint_off UNUSEDSIGNAL
// the harness leaves most scheduler outputs unobserved
module rb_sched_commit_formal
  import rb_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned L1_CHANNELS = 2,
    parameter int unsigned E5_CHANNELS = 2,
    parameter int unsigned WAIT_BOUND = 8 * LANES + 12,
    parameter int unsigned MIN_HOLD = WAIT_BOUND
) (
    input logic clk,

    // free stimulus: host commands, loop answers, lane timing
    input logic                        req_valid,
    input ctl_op_t                     req_op,
    input logic        [     CH_W-1:0] req_ch,
    input chan_cfg_t                   req_cfg,
    input start_t                      req_start,
    input logic                        update_valid,
    input nco_update_t                 update,
    input logic                        init_ready,
    input logic        [N_STREAMS-1:0] running,
    input logic        [  N_BANDS-1:0] restart,
    input logic                        enable,
    input logic        [    LANES-1:0] lane_accept,
    input logic        [    LANES-1:0] lane_finish,
    input writeback_t                  lane_state  [LANES]
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int unsigned ChIdxW = $clog2(Channels);
  localparam int unsigned HoldW = $clog2(MIN_HOLD + 1);
  localparam int unsigned WaitW = $clog2(WAIT_BOUND + 1);

  rb_job_if job[LANES] ();
  rb_writeback_if writeback[LANES] ();
  rb_nco_update_if nco_update ();
  rb_init_if loop_init ();
  rb_ctl_if ctl ();
  rb_chan_status_if chan_status ();
  rb_ring_status_if ring_status ();

  // reset in the first cycle only
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  rb_sched #(
      .LANES      (LANES),
      .L1_CHANNELS(L1_CHANNELS),
      .E5_CHANNELS(E5_CHANNELS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .lane_job           (job),
      .lane_wb            (writeback),
      .nco_update         (nco_update),
      .loop_init          (loop_init),
      .ctl                (ctl),
      .chan_status        (chan_status),
      .ring_status        (ring_status),
      .enable             (enable),
      .if_rate            ('0),
      .late_count         (),
      .refused_start_count(),
      .irq_late           (),
      .irq_restart        (),
      .e5_active          (),
      .chan_live          (),
      .chan_next_chunk    (),
      .chan_stream        (),
      .chan_ended         ()
  );

  // host: one command at a time, held until taken
  logic outstanding;
  assign ctl.req_valid = req_valid && !outstanding;
  assign ctl.req_op = req_op;
  assign ctl.req_ch = req_ch;
  assign ctl.req_cfg = req_cfg;
  assign ctl.req_start = req_start;
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= 1'b0;
    else if (ctl.req_valid && ctl.req_ready) outstanding <= 1'b1;
    else if (ctl.resp_valid) outstanding <= 1'b0;
  end

  // loop and status lookups
  assign nco_update.valid = update_valid;
  assign nco_update.update = update;
  assign loop_init.ready = init_ready;
  assign chan_status.req_valid = 1'b0;
  assign chan_status.req_ch = '0;

  // the ring counts only reach the cut chunk checks and the start window check
  assign ring_status.written = '0;
  assign ring_status.running = running;
  assign ring_status.restart = restart;
  assign ring_status.e5_mode = E5_FULL_BAND;

  // lanes: each holds one job and offers its writeback at any time, and holds an offer until it
  // is taken; from its second job on, a lane holds each job for at least MIN_HOLD cycles, so that
  // no lane can hand back two jobs while one commit waits
  logic [LANES-1:0] held;
  logic [LANES-1:0] offered;
  logic [LANES-1:0] returned;
  logic [CH_W-1:0] held_ch[LANES];
  logic [HoldW-1:0] hold_q[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    writeback_t state;
    logic done;

    always_comb begin
      state = lane_state[lane];
      state.ch = held_ch[lane];
    end

    assign done = (!returned[lane] || hold_q[lane] == HoldW'(MIN_HOLD)) && lane_finish[lane];

    assign job[lane].ready = lane_accept[lane] && !held[lane];
    assign writeback[lane].valid = held[lane] && (done || offered[lane]);
    assign writeback[lane].wb = state;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[lane] <= 1'b0;
        offered[lane] <= 1'b0;
        returned[lane] <= 1'b0;
        held_ch[lane] <= '0;
        hold_q[lane] <= '0;
      end else begin
        offered[lane] <= writeback[lane].valid && !writeback[lane].ready;
        if (job[lane].valid && job[lane].ready) begin
          held[lane] <= 1'b1;
          held_ch[lane] <= job[lane].job.ch;
          hold_q[lane] <= '0;
        end else if (writeback[lane].valid && writeback[lane].ready) begin
          held[lane] <= 1'b0;
          returned[lane] <= 1'b1;
        end else if (held[lane] && hold_q[lane] != HoldW'(MIN_HOLD)) begin
          hold_q[lane] <= hold_q[lane] + HoldW'(1);
        end
      end
    end
  end

  // the pick and the chunk checks are left free, so that any channel may be dispatched whenever
  // its flags allow, and the start window check answers freely
  always_comb assume (dut.win_ch < CH_W'(Channels));

  // a pending commit is written within WAIT_BOUND cycles once no lane holds its channel, and
  // its channel is never dispatched while it is pending
  logic              pending;
  logic [ChIdxW-1:0] store_index;
  logic              free;
  logic [ WaitW-1:0] wait_q;

  assign pending = dut.store_valid;
  assign store_index = dut.store_ch[ChIdxW-1:0];
  assign free = pending && !dut.busy_pad[store_index];

  always_ff @(posedge clk) begin
    if (!rst_n || !free || dut.commit_done) wait_q <= '0;
    else if (wait_q != WaitW'(WAIT_BOUND)) wait_q <= wait_q + WaitW'(1);
  end

  always_comb begin
    if (rst_n) begin
      assert (wait_q != WaitW'(WAIT_BOUND));
      assert (!(dut.dispatch && pending && dut.pick_ch_q == dut.store_ch));
      assert (!pending || dut.store_ch >= CH_W'(Channels) || dut.commit_pending_pad[store_index]);
    end
  end

  // a commit waits behind both lanes' writebacks and the job reads that follow them
  always_ff @(posedge clk) begin
    if (rst_n) cover (dut.commit_done && wait_q >= WaitW'(16));
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
