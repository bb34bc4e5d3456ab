module rb_host_cmd
  import rb_pkg::*;
#(
    parameter int unsigned CHANNELS = 80
) (
    input logic clk,
    input logic rst_n,

    // scheduler commands
    input logic                ctl_taken,
    input ctl_op_t             ctl_op,
    input logic     [CH_W-1:0] ctl_ch,
    input logic                ctl_four_quad,
    input logic                answer_valid,
    input cfg_err_t            answer_err,

    // host refusals
    input logic     e5_refuse,
    input logic     commit_refuse,
    input cfg_err_t commit_error,

    // channel of the access
    input  logic [      CH_W-1:0] chan,
    output logic                  chan_outstanding,
    input  logic [     GEN_W+4:0] status_flags,
    input  logic [   CHUNK_W-1:0] next_chunk,
    input  logic                  next_chunk_read,
    output logic [REG_DATA_W-1:0] status_word,

    // interrupt events and control
    input logic [       N_IRQ-1:0] irq_event,
    input logic [N_HOST_RINGS-1:0] ring_advance,
    input logic [N_HOST_RINGS-1:0] ring_drop,
    input logic [N_HOST_RINGS-1:0] ring_error,
    input logic [       N_IRQ-1:0] irq_clear,
    input logic [       N_IRQ-1:0] irq_enable,

    // status
    output logic                         cmd_outstanding,
    output ctl_op_t                      cmd_op,
    output logic     [         CH_W-1:0] cmd_chan,
    output cfg_err_t                     cmd_error,
    output logic     [EVENT_COUNT_W-1:0] refused_count,
    output logic     [        N_IRQ-1:0] irq_raw,
    output logic                         irq,

    // committed loop settings
    output logic [CHANNELS-1:0] chan_four_quad
);

  localparam int unsigned ChanIndexW = $clog2(CHANNELS);
  localparam int unsigned RefusedIncW = 2;
  localparam int unsigned StatusOutstandingBit = 8;
  localparam int unsigned StatusErrorLsb = 12;
  localparam int unsigned StatusPadW = StatusErrorLsb - StatusOutstandingBit - 1;

  cfg_err_t chan_error_q[CHANNELS];
  cfg_err_t chan_error;
  logic answer_refuse;
  logic answer_taken;
  logic [RefusedIncW-1:0] refused_inc_q;
  logic [N_IRQ-1:0] irq_set;

  assign answer_taken  = cmd_outstanding && answer_valid;
  assign answer_refuse = answer_taken && answer_err != CFG_OK;

  // last command and answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_outstanding <= 1'b0;
      cmd_op <= CTL_COMMIT;
      cmd_chan <= '0;
      cmd_error <= CFG_OK;
    end else begin
      if (ctl_taken) begin
        cmd_outstanding <= 1'b1;
        cmd_op <= ctl_op;
        cmd_chan <= ctl_ch;
        cmd_error <= CFG_OK;
      end
      if (e5_refuse) begin
        cmd_error <= CFG_ERR_E5_MODE;
      end else if (commit_refuse) begin
        cmd_op <= CTL_COMMIT;
        cmd_chan <= chan;
        cmd_error <= commit_error;
      end
      if (answer_taken) begin
        cmd_outstanding <= 1'b0;
        cmd_error <= answer_err;
      end
    end
  end

  // per-channel command error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < CHANNELS; ch++) chan_error_q[ch] <= CFG_OK;
    end else begin
      if (commit_refuse) chan_error_q[ChanIndexW'(chan)] <= commit_error;
      if (answer_taken) chan_error_q[ChanIndexW'(cmd_chan)] <= answer_err;
    end
  end

  // PLL type of every accepted commit
  logic cmd_four_quad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_four_quad_q <= 1'b0;
      chan_four_quad  <= '0;
    end else begin
      if (ctl_taken) cmd_four_quad_q <= ctl_four_quad;
      if (answer_taken && cmd_op == CTL_COMMIT && answer_err == CFG_OK) begin
        chan_four_quad[ChanIndexW'(cmd_chan)] <= cmd_four_quad_q;
      end
    end
  end

  assign chan_error = chan < CH_W'(CHANNELS) ? chan_error_q[ChanIndexW'(chan)] : CFG_OK;
  assign chan_outstanding = cmd_outstanding && cmd_chan == chan;

  // status flags
  assign status_word = next_chunk_read ? REG_DATA_W'(next_chunk) :
      REG_DATA_W'({chan_error, StatusPadW'(0), chan_outstanding, 1'b0, status_flags});

  // refusal count and interrupts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_inc_q <= '0;
      refused_count <= '0;
      irq_raw <= '0;
    end else begin
      refused_inc_q <= RefusedIncW'(e5_refuse || commit_refuse) + RefusedIncW'(answer_refuse);
      refused_count <= refused_count + EVENT_COUNT_W'(refused_inc_q);
      irq_raw <= (irq_raw & ~irq_clear) | irq_set;
    end
  end

  always_comb begin
    irq_set = irq_event;
    irq_set[IRQ_DUMP_RING] = irq_event[IRQ_DUMP_RING] | ring_advance[RING_DUMP];
    irq_set[IRQ_MEAS_RING] = irq_event[IRQ_MEAS_RING] | ring_advance[RING_MEAS];
    irq_set[IRQ_SYM_RING] = irq_event[IRQ_SYM_RING] | ring_advance[RING_SYM];
    irq_set[IRQ_ACQ_RING] = irq_event[IRQ_ACQ_RING] | ring_advance[RING_ACQ];
    irq_set[IRQ_DEC_RING] = irq_event[IRQ_DEC_RING] | ring_advance[RING_DEC];
    irq_set[IRQ_RECORD_DROP] = irq_event[IRQ_RECORD_DROP] | (|ring_drop);
    irq_set[IRQ_AXI_ERROR] = irq_event[IRQ_AXI_ERROR] | (|ring_error);
    irq_set[IRQ_CFG_ERROR] = irq_event[IRQ_CFG_ERROR] | e5_refuse | commit_refuse | answer_refuse;
  end

  assign irq = |(irq_raw & irq_enable);

endmodule
