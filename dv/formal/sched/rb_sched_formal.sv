// verilator lint_off UNUSEDSIGNAL
// the harness leaves most scheduler outputs unobserved
module rb_sched_formal
  import rb_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned L1_CHANNELS = 2,
    parameter int unsigned E5_CHANNELS = 2
) (
    input logic clk,

    // free stimulus: host commands, loop answers, ring progress, lane timing
    input logic                                      req_valid,
    input ctl_op_t                                   req_op,
    input logic        [     CH_W-1:0]               req_ch,
    input chan_cfg_t                                 req_cfg,
    input start_t                                    req_start,
    input logic                                      update_valid,
    input nco_update_t                               update,
    input logic                                      init_ready,
    input logic        [N_STREAMS-1:0][SCOUNT_W-1:0] written,
    input logic        [N_STREAMS-1:0]               running,
    input logic        [  N_BANDS-1:0]               restart,
    input logic                                      enable,
    input logic        [    LANES-1:0]               lane_accept,
    input logic        [    LANES-1:0]               lane_finish,
    input writeback_t                                lane_state  [LANES]
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;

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

  // ring: counts only grow
  assign ring_status.written = written;
  assign ring_status.running = running;
  assign ring_status.restart = restart;
  assign ring_status.e5_mode = E5_FULL_BAND;

  // lanes: each holds one job from its handshake until its writeback lands, and holds a
  // writeback it has offered until it is taken
  logic [LANES-1:0] held;
  logic [ CH_W-1:0] held_ch [LANES];
  logic [LANES-1:0] offered;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    writeback_t state;

    always_comb begin
      state = lane_state[lane];
      state.ch = held_ch[lane];
    end

    assign job[lane].ready = lane_accept[lane] && !held[lane];
    assign writeback[lane].valid = held[lane] && (lane_finish[lane] || offered[lane]);
    assign writeback[lane].wb = state;

    always_ff @(posedge clk) begin
      if (!rst_n) offered[lane] <= 1'b0;
      else offered[lane] <= writeback[lane].valid && !writeback[lane].ready;

      if (!rst_n) begin
        held[lane] <= 1'b0;
        held_ch[lane] <= '0;
      end else if (job[lane].valid && job[lane].ready) begin
        held[lane] <= 1'b1;
        held_ch[lane] <= job[lane].job.ch;
      end else if (writeback[lane].valid && writeback[lane].ready) begin
        held[lane] <= 1'b0;
      end
    end
  end

  // exclusive ownership: a job never goes to one lane while another lane holds its channel
  logic [LANES-1:0] fire;
  logic [ CH_W-1:0] fire_ch[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fire
    assign fire[lane] = job[lane].valid && job[lane].ready;
    assign fire_ch[lane] = job[lane].job.ch;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int other = 0; other < LANES; other++) begin
          if (other != lane && fire[lane] && held[other]) assert (fire_ch[lane] != held_ch[other]);
        end
      end
    end
  end

  // a dispatch is reachable, so the proof is not empty
  always_ff @(posedge clk) begin
    if (rst_n) cover (fire[0]);
  end

`ifdef FREE_PICK
  // with the selection tree cut, the pick is any channel at any time, which the tree's own
  // proof narrows to a real channel; a pick may then name a channel that a lane holds, as a
  // stale pick from a deep tree does, while a lane is free to take it
  always_comb assume (dut.win_ch < CH_W'(Channels));

  always_ff @(posedge clk) begin
    if (rst_n) cover (fire[1] && held[0]);
    if (rst_n) cover (dut.pick_valid_q && dut.busy_pad[dut.pick_ch_q[1:0]] && |dut.job_ready);
  end
`endif

  // the ring only moves forward
  logic [N_STREAMS-1:0][SCOUNT_W-1:0] written_q;
  always_ff @(posedge clk) written_q <= written;
  always_comb if (rst_n) for (int s = 0; s < N_STREAMS; s++) assume (written[s] >= written_q[s]);

endmodule
// verilator lint_on UNUSEDSIGNAL
