module rb_meas
  import rb_pkg::*;
#(
    parameter int unsigned LANES    = 8,
    parameter int unsigned CHANNELS = 80
) (
    // front end
    input  logic              fe_clk,
    input  logic              fe_rst_n,
    input  logic [TICK_W-1:0] fe_tick,
    input  logic              time_mark,
    output logic              pps_out,

    // core
    input logic clk,
    input logic rst_n,

    rb_reg_if.unit         regs,
    rb_record_if.source    record,
    rb_ring_status_if.user ring_status,

    // scheduler views of the channels
    input logic    [CHANNELS-1:0]              chan_live,
    input logic    [CHANNELS-1:0][CHUNK_W-1:0] chan_next_chunk,
    input stream_t [CHANNELS-1:0]              chan_stream,
    input logic    [CHANNELS-1:0]              chan_ended,

    // jobs taken by the lanes
    input logic [LANES-1:0] job_fire,
    // verilator lint_off UNUSEDSIGNAL
    // job fields for the latch
    input job_t             job     [LANES],
    // verilator lint_on UNUSEDSIGNAL

    output logic irq_time_mark
);

  localparam int unsigned PpsW = 1 + 32 + 32 + TICK_W;
  localparam int unsigned TickW = 1 + TICK_W;
  localparam int unsigned MarkW = 16 + TICK_W;

  // front-end side
  logic                   pps_cfg_valid;
  logic [       PpsW-1:0] pps_cfg_word;
  logic                   tick_ready;
  logic                   tick_fresh;
  logic [     TICK_W-1:0] tick_value;
  logic                   fe_mark_valid;
  logic                   fe_mark_ready;
  logic [     TICK_W-1:0] fe_mark_stamp;
  logic [MARK_LOST_W-1:0] fe_mark_lost;

  rb_meas_fe u_fe (
      .clk       (fe_clk),
      .rst_n     (fe_rst_n),
      .tick      (fe_tick),
      .time_mark (time_mark),
      .pps_out   (pps_out),
      .cfg_valid (pps_cfg_valid),
      .cfg_enable(pps_cfg_word[PpsW-1]),
      .cfg_period(pps_cfg_word[PpsW-2-:32]),
      .cfg_width (pps_cfg_word[TICK_W+31-:32]),
      .cfg_offset(pps_cfg_word[TICK_W-1:0]),
      .tick_ready(tick_ready),
      .tick_fresh(tick_fresh),
      .tick_value(tick_value),
      .mark_valid(fe_mark_valid),
      .mark_ready(fe_mark_ready),
      .mark_stamp(fe_mark_stamp),
      .mark_lost (fe_mark_lost)
  );

  // crossings
  logic                  core_tick_valid;
  logic [     TickW-1:0] core_tick_word;
  logic                  core_mark_valid;
  logic [     MarkW-1:0] core_mark_word;
  logic                  pps_valid;
  logic                  pps_ready;
  logic                  pps_enable;
  logic [PPS_TIME_W-1:0] pps_period;
  logic [PPS_TIME_W-1:0] pps_width;
  logic [    TICK_W-1:0] pps_offset;

  rb_hs_cross #(
      .WIDTH(TickW)
  ) u_tick_cross (
      .sclk   (fe_clk),
      .srst_n (fe_rst_n),
      .s_valid(1'b1),
      .s_ready(tick_ready),
      .s_data ({tick_fresh, tick_value}),
      .dclk   (clk),
      .drst_n (rst_n),
      .d_valid(core_tick_valid),
      .d_data (core_tick_word)
  );

  rb_hs_cross #(
      .WIDTH(MarkW)
  ) u_mark_cross (
      .sclk   (fe_clk),
      .srst_n (fe_rst_n),
      .s_valid(fe_mark_valid),
      .s_ready(fe_mark_ready),
      .s_data ({fe_mark_lost, fe_mark_stamp}),
      .dclk   (clk),
      .drst_n (rst_n),
      .d_valid(core_mark_valid),
      .d_data (core_mark_word)
  );

  rb_hs_cross #(
      .WIDTH(PpsW)
  ) u_pps_cross (
      .sclk   (clk),
      .srst_n (rst_n),
      .s_valid(pps_valid),
      .s_ready(pps_ready),
      .s_data ({pps_enable, pps_period, pps_width, pps_offset}),
      .dclk   (fe_clk),
      .drst_n (fe_rst_n),
      .d_valid(pps_cfg_valid),
      .d_data (pps_cfg_word)
  );

  // registers, time and time marks
  logic                     time_valid;
  logic [       TICK_W-1:0] known_tick;
  logic                     mark_record_valid;
  logic                     mark_record_ready;
  logic [       TICK_W-1:0] mark_record_stamp;
  logic [EVENT_COUNT_W-1:0] mark_record_count;
  logic [EVENT_COUNT_W-1:0] mark_record_lost;
  logic                     mark_record_lost_flag;
  logic                     periodic;
  logic                     command;
  logic [ MEAS_BOUND_W-1:0] bound;
  logic [       TICK_W-1:0] next_instant;
  logic                     next_changed;
  logic                     next_advance;
  logic                     epoch_open;
  logic [ MEAS_EPOCH_W-1:0] epoch_count;
  logic [EVENT_COUNT_W-1:0] skip_count;
  logic [       TICK_W-1:0] last_instant;

  rb_meas_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs                 (regs),
      .tick_valid           (core_tick_valid),
      .tick_fresh           (core_tick_word[TickW-1]),
      .tick_value           (core_tick_word[TICK_W-1:0]),
      .time_valid           (time_valid),
      .known_tick           (known_tick),
      .mark_valid           (core_mark_valid),
      .mark_stamp           (core_mark_word[TICK_W-1:0]),
      .mark_lost            (core_mark_word[MarkW-1:TICK_W]),
      .irq_time_mark        (irq_time_mark),
      .mark_record_valid    (mark_record_valid),
      .mark_record_ready    (mark_record_ready),
      .mark_record_stamp    (mark_record_stamp),
      .mark_record_count    (mark_record_count),
      .mark_record_lost     (mark_record_lost),
      .mark_record_lost_flag(mark_record_lost_flag),
      .pps_valid            (pps_valid),
      .pps_ready            (pps_ready),
      .pps_enable           (pps_enable),
      .pps_period           (pps_period),
      .pps_width            (pps_width),
      .pps_offset           (pps_offset),
      .periodic             (periodic),
      .command              (command),
      .bound                (bound),
      .next_instant         (next_instant),
      .next_changed         (next_changed),
      .next_advance         (next_advance),
      .epoch_open           (epoch_open),
      .epoch_count          (epoch_count),
      .skip_count           (skip_count),
      .last_instant         (last_instant)
  );

  // lane job, one a cycle
  logic job_valid;
  job_t job_taken;

  always_comb begin
    job_valid = |job_fire;
    job_taken = job[0];
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (job_fire[lane]) job_taken = job[lane];
    end
  end

  // epochs
  logic                          capture_valid;
  logic                          capture_room;
  logic    [   MEAS_EPOCH_W-1:0] capture_epoch;
  stream_t                       capture_stream;
  logic    [SAMPLE_OFFSET_W-1:0] capture_offset;
  job_t                          capture_job;
  logic                          latch_idle;
  logic                          epoch_record_valid;
  logic                          epoch_record_ready;
  logic    [          SEQ_W-1:0] epoch_record_number;
  logic    [         TICK_W-1:0] epoch_record_instant;
  logic                          epoch_record_bounded;
  logic                          epoch_record_commanded;
  logic    [   MAX_CHANNELS-1:0] epoch_record_reported;
  logic    [   MAX_CHANNELS-1:0] epoch_record_absent;
  logic    [   MAX_CHANNELS-1:0] epoch_record_missing;

  rb_meas_epoch #(
      .CHANNELS(CHANNELS)
  ) u_epoch (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_valid      (time_valid),
      .known_tick      (known_tick),
      .periodic        (periodic),
      .next_instant    (next_instant),
      .next_changed    (next_changed),
      .command         (command),
      .bound           (bound),
      .next_advance    (next_advance),
      .origin          (ring_status.origin),
      .running         (ring_status.running),
      .chan_live       (chan_live),
      .chan_next_chunk (chan_next_chunk),
      .chan_stream     (chan_stream),
      .chan_ended      (chan_ended),
      .job_valid       (job_valid),
      .job             (job_taken),
      .capture_valid   (capture_valid),
      .capture_room    (capture_room),
      .capture_epoch   (capture_epoch),
      .capture_stream  (capture_stream),
      .capture_offset  (capture_offset),
      .capture_job     (capture_job),
      .latch_idle      (latch_idle),
      .record_valid    (epoch_record_valid),
      .record_ready    (epoch_record_ready),
      .record_epoch    (epoch_record_number),
      .record_instant  (epoch_record_instant),
      .record_bounded  (epoch_record_bounded),
      .record_commanded(epoch_record_commanded),
      .record_reported (epoch_record_reported),
      .record_absent   (epoch_record_absent),
      .record_missing  (epoch_record_missing),
      .open            (epoch_open),
      .epoch_count     (epoch_count),
      .skip_count      (skip_count),
      .last_instant    (last_instant)
  );

  // extrapolation to the epoch instant
  logic                              chan_valid;
  logic                              chan_ready;
  logic        [           CH_W-1:0] chan_ch;
  logic        [          GEN_W-1:0] chan_gen;
  logic        [   MEAS_EPOCH_W-1:0] chan_epoch;
  logic        [        CHUNK_W-1:0] chan_chunk;
  stream_t                           chan_ref;
  logic        [SAMPLE_OFFSET_W-1:0] chan_offset;
  logic                              chan_split;
  logic                              chan_wrap;
  logic        [         TICK_W-1:0] chan_carrier;
  logic        [     CHIP_IDX_W-1:0] chan_code_idx;
  logic        [    CHIP_FRAC_W-1:0] chan_code_frac;
  logic        [     CHIP_IDX_W-1:0] chan_fine_idx;
  logic        [    CHIP_FRAC_W-1:0] chan_fine_frac;
  logic signed [         RATE_W-1:0] chan_carr_rate;
  logic        [         RATE_W-1:0] chan_code_rate;
  logic signed [    CHIP_FRAC_W-1:0] chan_sc_offset;
  logic        [        EPOCH_W-1:0] chan_epoch_count;
  logic        [      SEC_IDX_W-1:0] chan_sec_idx;
  loop_mode_t                        chan_mode;

  rb_meas_latch u_latch (
      .clk            (clk),
      .rst_n          (rst_n),
      .capture_valid  (capture_valid),
      .capture_room   (capture_room),
      .capture_epoch  (capture_epoch),
      .capture_stream (capture_stream),
      .capture_offset (capture_offset),
      .capture_job    (capture_job),
      .idle           (latch_idle),
      .out_valid      (chan_valid),
      .out_ready      (chan_ready),
      .out_ch         (chan_ch),
      .out_gen        (chan_gen),
      .out_epoch      (chan_epoch),
      .out_chunk      (chan_chunk),
      .out_stream     (chan_ref),
      .out_offset     (chan_offset),
      .out_split      (chan_split),
      .out_wrap       (chan_wrap),
      .out_carrier    (chan_carrier),
      .out_code_idx   (chan_code_idx),
      .out_code_frac  (chan_code_frac),
      .out_fine_idx   (chan_fine_idx),
      .out_fine_frac  (chan_fine_frac),
      .out_carr_rate  (chan_carr_rate),
      .out_code_rate  (chan_code_rate),
      .out_sc_offset  (chan_sc_offset),
      .out_epoch_count(chan_epoch_count),
      .out_sec_idx    (chan_sec_idx),
      .out_mode       (chan_mode)
  );

  // records
  rb_meas_rec #(
      .CHANNELS(CHANNELS)
  ) u_rec (
      .clk             (clk),
      .rst_n           (rst_n),
      .chan_valid      (chan_valid),
      .chan_ready      (chan_ready),
      .chan_ch         (chan_ch),
      .chan_gen        (chan_gen),
      .chan_epoch      (chan_epoch),
      .chan_chunk      (chan_chunk),
      .chan_stream     (chan_ref),
      .chan_offset     (chan_offset),
      .chan_split      (chan_split),
      .chan_wrap       (chan_wrap),
      .chan_carrier    (chan_carrier),
      .chan_code_idx   (chan_code_idx),
      .chan_code_frac  (chan_code_frac),
      .chan_fine_idx   (chan_fine_idx),
      .chan_fine_frac  (chan_fine_frac),
      .chan_carr_rate  (chan_carr_rate),
      .chan_code_rate  (chan_code_rate),
      .chan_sc_offset  (chan_sc_offset),
      .chan_epoch_count(chan_epoch_count),
      .chan_sec_idx    (chan_sec_idx),
      .chan_mode       (chan_mode),
      .epoch_valid     (epoch_record_valid),
      .epoch_ready     (epoch_record_ready),
      .epoch_number    (epoch_record_number),
      .epoch_instant   (epoch_record_instant),
      .epoch_bounded   (epoch_record_bounded),
      .epoch_commanded (epoch_record_commanded),
      .epoch_reported  (epoch_record_reported),
      .epoch_absent    (epoch_record_absent),
      .epoch_missing   (epoch_record_missing),
      .mark_valid      (mark_record_valid),
      .mark_ready      (mark_record_ready),
      .mark_stamp      (mark_record_stamp),
      .mark_count      (mark_record_count),
      .mark_lost       (mark_record_lost),
      .mark_lost_flag  (mark_record_lost_flag),
      .record          (record)
  );

endmodule
