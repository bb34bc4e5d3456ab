module rb_sched_ctl
  import rb_pkg::*;
#(
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32,
    parameter logic [N_STREAMS-1:0][MARGIN_W-1:0] MARGIN = '0
) (
    input logic clk,
    input logic rst_n,

    // host commands
    input  logic                 req_valid,
    input  ctl_op_t              req_op,
    input  logic      [CH_W-1:0] req_ch,
    input  chan_cfg_t            req_cfg,
    // verilator lint_off UNUSEDSIGNAL
    // start channel
    input  start_t               req_start,
    // verilator lint_on UNUSEDSIGNAL
    output logic                 req_ready,
    output logic                 resp_valid,
    output cfg_err_t             resp_err,

    // channel state
    input logic    [L1_CHANNELS+E5_CHANNELS-1:0] chan_active,
    input logic    [L1_CHANNELS+E5_CHANNELS-1:0] chan_start_pending,
    input logic    [L1_CHANNELS+E5_CHANNELS-1:0] chan_busy,
    input logic    [L1_CHANNELS+E5_CHANNELS-1:0] chan_update_pending,
    input stream_t                               chan_lo            [L1_CHANNELS+E5_CHANNELS],
    input stream_t                               chan_hi            [L1_CHANNELS+E5_CHANNELS],
    input logic    [                  GEN_W-1:0] chan_gen           [L1_CHANNELS+E5_CHANNELS],

    // ring
    input logic [N_STREAMS-1:0][SCOUNT_W-1:0] written,
    input logic [N_STREAMS-1:0]               running,
    input logic [  N_BANDS-1:0]               restart,

    // channel events
    output logic               commit_accept,
    output logic               stop_fire,
    output logic               start_accept,
    output logic               start_refused,
    output logic [   CH_W-1:0] event_ch,
    output logic [CHUNK_W-1:0] start_chunk,

    // pending commit
    output logic                 store_valid,
    output logic      [CH_W-1:0] store_ch,
    output chan_cfg_t            store_cfg,
    input  logic                 commit_done,

    // pending start
    output logic                    slot_write,
    output logic         [CH_W-1:0] slot_ch,
    output nco_state_t              slot_nco,
    output lfsr_states_t            slot_lfsr,
    input  logic                    start_done,

    // start initialization through the loop
    output logic                     init_valid,
    output logic        [  CH_W-1:0] init_ch,
    output logic        [ GEN_W-1:0] init_gen,
    output logic signed [RATE_W-1:0] init_carr_rate,
    output logic        [RATE_W-1:0] init_code_rate,
    input  logic                     init_ready
);

  localparam int unsigned WindowAheadW = START_WINDOW_LOG2;
  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int unsigned ChIdxW = Channels > 1 ? $clog2(Channels) : 1;
  localparam int unsigned ChSlots = 2 ** ChIdxW;
  localparam int unsigned CheckStages = 2;

  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_WAIT,
    SLOT_WRITE,
    SLOT_INIT
  } slot_state_t;

  logic                                        handshake;
  logic                                        command_busy_q;
  logic        [CheckStages-1:0]               check_q;
  logic        [       CH_W-1:0]               check_ch_q;
  logic        [    CHUNK_W-1:0]               check_chunk_q;
  logic                                        check_busy_q;
  logic                                        check_restart_q;
  logic        [  N_STREAMS-1:0]               check_running_q;
  logic        [  N_STREAMS-1:0][SCOUNT_W-1:0] check_written_q;
  logic        [  N_STREAMS-1:0][SCOUNT_W-1:0] check_limit_q;
  logic        [  N_STREAMS-1:0][   CHUNK_W:0] check_ahead_q;
  logic                                        check_band;
  logic                                        restart_now;
  logic        [  N_STREAMS-1:0]               in_window;
  logic                                        streams_running;
  logic                                        streams_inside;
  cfg_err_t                                    start_err;
  stream_t                                     check_lo;
  stream_t                                     check_hi;

  slot_state_t                                 slot_state_q;
  logic        [      GEN_W-1:0]               slot_gen_q;
  logic signed [     RATE_W-1:0]               slot_carr_rate_q;
  logic        [     RATE_W-1:0]               slot_code_rate_q;

  // channel views padded to every index, so that a read past the last channel gives zero in
  // simulation and netlist alike
  logic        [    ChSlots-1:0]               active_pad;
  logic        [    ChSlots-1:0]               start_pending_pad;
  logic        [    ChSlots-1:0]               busy_pad;
  logic        [    ChSlots-1:0]               update_pending_pad;
  stream_t                                     lo_pad             [ChSlots];
  stream_t                                     hi_pad             [ChSlots];
  logic        [      GEN_W-1:0]               gen_pad            [ChSlots];

  assign active_pad         = ChSlots'(chan_active);
  assign start_pending_pad  = ChSlots'(chan_start_pending);
  assign busy_pad           = ChSlots'(chan_busy);
  assign update_pending_pad = ChSlots'(chan_update_pending);

  for (genvar ch = 0; ch < ChSlots; ch++) begin : g_pad
    if (ch < Channels) begin : g_channel
      assign lo_pad[ch]  = chan_lo[ch];
      assign hi_pad[ch]  = chan_hi[ch];
      assign gen_pad[ch] = chan_gen[ch];
    end else begin : g_none
      assign lo_pad[ch]  = STREAM_L1;
      assign hi_pad[ch]  = STREAM_L1;
      assign gen_pad[ch] = '0;
    end
  end

  assign handshake = req_valid && req_ready;

  always_comb begin
    req_ready = rst_n && !command_busy_q;
    if (req_op == CTL_COMMIT && store_valid && store_ch != req_ch) req_ready = 1'b0;
    if (req_op == CTL_START && slot_state_q != SLOT_IDLE) req_ready = 1'b0;
  end

  // commit and stop are decided at once, a start over three cycles
  assign commit_accept = handshake && req_op == CTL_COMMIT && !store_valid;
  assign stop_fire = handshake && req_op == CTL_STOP && active_pad[req_ch[ChIdxW-1:0]] &&
      !start_pending_pad[req_ch[ChIdxW-1:0]];
  assign event_ch = check_q[1] ? check_ch_q : req_ch;
  assign start_chunk = check_chunk_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_busy_q <= 1'b0;
      resp_valid     <= 1'b0;
      resp_err       <= CFG_OK;
      check_q        <= '0;
    end else begin
      resp_valid <= 1'b0;
      check_q    <= {check_q[0], handshake && req_op == CTL_START};
      if (resp_valid) command_busy_q <= 1'b0;
      if (handshake) command_busy_q <= 1'b1;

      if (handshake && req_op == CTL_COMMIT) begin
        resp_valid <= 1'b1;
        resp_err   <= store_valid ? CFG_ERR_BUSY : CFG_OK;
      end
      if (handshake && req_op == CTL_STOP) begin
        resp_valid <= 1'b1;
        resp_err   <= start_pending_pad[req_ch[ChIdxW-1:0]] ? CFG_ERR_BUSY : CFG_OK;
      end
      if (handshake && req_op != CTL_COMMIT && req_op != CTL_STOP && req_op != CTL_START) begin
        resp_valid <= 1'b1;
        resp_err   <= CFG_ERR_BUSY;
      end
      if (check_q[1]) begin
        resp_valid <= 1'b1;
        resp_err   <= start_err;
      end
    end
  end

  // pending commit store
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_valid <= 1'b0;
    end else if (commit_accept) begin
      store_valid <= 1'b1;
    end else if (commit_done) begin
      store_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_accept) begin
      store_ch  <= req_ch;
      store_cfg <= req_cfg;
    end
  end

  // start window check
  assign check_band  = check_ch_q >= CH_W'(L1_CHANNELS);
  assign restart_now = restart[check_band];

  always_ff @(posedge clk) begin
    if (handshake && req_op == CTL_START) begin
      check_ch_q      <= req_ch;
      check_chunk_q   <= req_start.chunk;
      check_busy_q    <= active_pad[req_ch[ChIdxW-1:0]] || start_pending_pad[req_ch[ChIdxW-1:0]];
      check_restart_q <= restart[req_ch>=CH_W'(L1_CHANNELS)];
      check_running_q <= running;
      check_written_q <= written;
    end else if (check_q[0]) begin
      check_restart_q <= check_restart_q || restart_now;
    end

    for (int stream = 0; stream < N_STREAMS; stream++) begin
      check_limit_q[stream] <= {check_chunk_q, CHUNK_LOG2'(0)} +
          SCOUNT_W'(MARGIN[stream] - 16'(CHUNK_SAMPLES));
      check_ahead_q[stream] <= {1'b0, check_chunk_q} -
          {1'b0, check_written_q[stream][SCOUNT_W-1:CHUNK_LOG2]};
    end
  end

  always_comb begin
    for (int stream = 0; stream < N_STREAMS; stream++) begin
      in_window[stream] = check_written_q[stream] < check_limit_q[stream] &&
          (check_ahead_q[stream][CHUNK_W] ||
           check_ahead_q[stream][CHUNK_W-1:WindowAheadW] == '0);
    end
    check_lo = lo_pad[check_ch_q[ChIdxW-1:0]];
    check_hi = hi_pad[check_ch_q[ChIdxW-1:0]];
    streams_running = check_running_q[check_lo] && check_running_q[check_hi];
    streams_inside = in_window[check_lo] && in_window[check_hi];
    if (check_busy_q) begin
      start_err = CFG_ERR_BUSY;
    end else if (!streams_running || check_restart_q || restart_now) begin
      start_err = CFG_ERR_STREAM;
    end else if (!streams_inside) begin
      start_err = CFG_ERR_START_WINDOW;
    end else begin
      start_err = CFG_OK;
    end
  end

  assign start_accept  = check_q[1] && start_err == CFG_OK;
  assign start_refused = check_q[1] && start_err != CFG_OK;

  // pending start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_state_q <= SLOT_IDLE;
    end else begin
      case (slot_state_q)
        SLOT_IDLE: if (start_accept) slot_state_q <= SLOT_WAIT;
        SLOT_WAIT:
        if (!busy_pad[slot_ch[ChIdxW-1:0]] && !update_pending_pad[slot_ch[ChIdxW-1:0]])
          slot_state_q <= SLOT_WRITE;
        SLOT_WRITE: if (start_done) slot_state_q <= SLOT_INIT;
        default: if (init_ready) slot_state_q <= SLOT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (handshake && req_op == CTL_START && slot_state_q == SLOT_IDLE) begin
      slot_ch          <= req_ch;
      slot_nco         <= req_start.nco;
      slot_lfsr        <= req_start.lfsr;
      slot_carr_rate_q <= req_start.carr_rate;
      slot_code_rate_q <= req_start.code_rate;
    end
    if (start_accept) slot_gen_q <= gen_pad[check_ch_q[ChIdxW-1:0]] + 1'b1;
  end

  assign slot_write     = slot_state_q == SLOT_WRITE;
  assign init_valid     = slot_state_q == SLOT_INIT;
  assign init_ch        = slot_ch;
  assign init_gen       = slot_gen_q;
  assign init_carr_rate = slot_carr_rate_q;
  assign init_code_rate = slot_code_rate_q;

endmodule
