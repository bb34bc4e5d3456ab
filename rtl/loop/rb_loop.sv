module rb_loop
  import rb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    rb_disc_if.loop disc,
    rb_nco_update_if.loop update,
    rb_init_if.loop init,
    rb_reg_if.unit regs,
    output logic irq_lock,
    output logic irq_coast_timeout
);

  localparam int StateDepth = 128;
  localparam int StateWidth = 256;
  localparam int StateBits = $bits(loop_state_t);
  localparam loop_step_t StepState = loop_step_t'(1);
  localparam loop_step_t StepNull = loop_step_t'(2);
  localparam loop_step_t StepDone = loop_step_t'(18);

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    OFFER
  } phase_t;

  // request in progress
  phase_t phase_q;
  loop_step_t step_q;
  logic is_init_q;
  logic is_null_q;
  disc_t job_q;
  logic [CH_W-1:0] init_ch_q;
  logic [GEN_W-1:0] init_gen_q;
  logic signed [RATE_W-1:0] init_carr_q;
  logic [RATE_W-1:0] init_code_q;
  logic take_init;
  logic take_disc;
  logic rmw_busy;

  assign take_init  = phase_q == IDLE && init.valid && rst_n;
  assign take_disc  = phase_q == IDLE && !init.valid && disc.valid && rst_n && !rmw_busy;
  assign init.ready = take_init;
  assign disc.ready = take_disc;

  // registers and aiding
  logic aid_valid;
  logic monitor;
  logic signed [RATE_W-1:0] aid_rate;
  loop_limits_t limits;
  logic aid_valid_q;
  logic monitor_q;
  logic signed [RATE_W-1:0] aid_rate_q;
  loop_limits_t limits_q;

  always_ff @(posedge clk) begin
    if (take_disc) begin
      job_q <= disc.disc;
      aid_valid_q <= aid_valid;
      monitor_q <= monitor;
      limits_q <= limits;
    end
    if (phase_q == RUN && step_q == StepState) aid_rate_q <= aid_rate;
    if (take_init) begin
      init_ch_q   <= init.ch;
      init_gen_q  <= init.gen;
      init_carr_q <= init.carr_rate;
      init_code_q <= init.code_rate;
    end
  end

  // state RAM
  logic [MAX_CHANNELS-1:0] initialized_q;
  logic ram_en;
  logic ram_we;
  logic [$clog2(StateDepth)-1:0] ram_addr;
  logic [StateWidth-1:0] ram_wdata;
  // verilator lint_off UNUSEDSIGNAL
  // spare bits of the state word
  logic [StateWidth-1:0] ram_rdata;
  // verilator lint_on UNUSEDSIGNAL
  loop_state_t state_q;
  loop_state_t state_new;
  loop_state_t init_state;
  logic signed [LOOP_ACC_W-1:0] w_avg_q;
  logic signed [LOOP_ACC_W-1:0] w_avg_new;
  logic stale_q;
  logic state_free;
  logic status_read;
  logic [CH_W-1:0] status_ch;

  rb_ram_sp #(
      .DEPTH(StateDepth),
      .WIDTH(StateWidth)
  ) u_state (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  logic init_write;
  logic closed_write;

  assign init_write   = phase_q == RUN && is_init_q && step_q == StepState;
  assign closed_write = phase_q == RUN && !is_init_q && !is_null_q && step_q == StepDone;
  assign state_free   = !(init_write || closed_write || take_disc);

  always_comb begin
    init_state = '0;
    init_state.gen = init_gen_q;
    init_state.w = LOOP_ACC_W'(init_carr_q) <<< (LOOP_ACC_W - RATE_W);
    init_state.mode = MODE_CODE_ONLY;
  end

  always_comb begin
    ram_wdata = '0;
    if (init_write) begin
      ram_wdata = StateWidth'({init_state.w, init_state});
      ram_addr  = init_ch_q;
    end else if (closed_write) begin
      ram_wdata = StateWidth'({w_avg_new, state_new});
      ram_addr  = job_q.ch;
    end else if (take_disc) begin
      ram_addr = disc.disc.ch;
    end else begin
      ram_addr = status_ch;
    end
    ram_we = init_write || closed_write;
    ram_en = ram_we || take_disc || status_read;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      initialized_q <= '0;
    end else if (init_write) begin
      initialized_q[init_ch_q] <= 1'b1;
    end
  end

  assign disc.clear = init_write;
  assign disc.clear_ch = init_ch_q;

  // step 1 captures the state
  always_ff @(posedge clk) begin
    if (phase_q == RUN && step_q == StepState) begin
      state_q <= loop_state_t'(ram_rdata[StateBits-1:0]);
      w_avg_q <= ram_rdata[StateBits+:LOOP_ACC_W];
      stale_q <= !initialized_q[job_q.ch];
    end
  end

  logic null_now;

  assign null_now = stale_q || state_q.gen != job_q.gen || job_q.null_disc || !job_q.cfg.loop_closed;

  // registers
  logic sp_event;
  logic lock_lost;
  logic coast_timeout;

  rb_loop_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs          (regs),
      .loop_take     (take_disc),
      .loop_ch       (disc.disc.ch),
      .loop_aid_valid(aid_valid),
      .loop_monitor  (monitor),
      .loop_aid_rate (aid_rate),
      .limits        (limits),
      .rmw_busy      (rmw_busy),
      .state_free    (state_free),
      .status_read   (status_read),
      .status_ch     (status_ch),
      .status_started(initialized_q[status_ch]),
      .status_data   (loop_state_t'(ram_rdata[StateBits-1:0])),
      .sp_step       (closed_write && sp_event),
      .coast_timeout (closed_write && coast_timeout)
  );

  // loop arithmetic
  logic signed [RATE_W-1:0] carr_new;
  logic [RATE_W-1:0] code_new;
  logic signed [SC_OFFSET_W-1:0] sc_new;
  loop_mode_t mode_new;

  rb_loop_calc u_calc (
      .clk          (clk),
      .step         (step_q),
      .job          (job_q),
      .state        (state_q),
      .w_avg        (w_avg_q),
      .aid_rate     (aid_rate_q),
      .aid_valid    (aid_valid_q),
      .monitor      (monitor_q),
      .limits       (limits_q),
      .state_new    (state_new),
      .w_avg_new    (w_avg_new),
      .carr_rate    (carr_new),
      .code_rate    (code_new),
      .sc_offset    (sc_new),
      .mode         (mode_new),
      .lock_lost    (lock_lost),
      .coast_timeout(coast_timeout),
      .sp_event     (sp_event)
  );

  // sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= IDLE;
      step_q <= '0;
      is_init_q <= 1'b0;
      is_null_q <= 1'b0;
    end else begin
      unique case (phase_q)
        IDLE: begin
          step_q <= '0;
          if (take_init || take_disc) begin
            phase_q <= RUN;
            step_q <= StepState;
            is_init_q <= take_init;
            is_null_q <= 1'b0;
          end
        end
        RUN: begin
          step_q <= step_q + 1'b1;
          if (is_init_q && step_q == StepState) phase_q <= OFFER;
          if (!is_init_q && step_q == StepNull && null_now) begin
            is_null_q <= 1'b1;
            phase_q   <= OFFER;
          end
          if (step_q == StepDone) phase_q <= OFFER;
        end
        default: begin
          if (update.ready) phase_q <= IDLE;
        end
      endcase
    end
  end

  // update register
  nco_update_t update_q;
  logic lost_q;
  logic coast_out_q;

  always_ff @(posedge clk) begin
    if (phase_q == RUN && is_init_q && step_q == StepState) begin
      update_q <= '0;
      update_q.ch <= init_ch_q;
      update_q.gen <= init_gen_q;
      update_q.write <= 1'b1;
      update_q.ctl.mode <= MODE_CODE_ONLY;
      update_q.ctl.code_rate <= init_code_q;
      update_q.ctl.carr_rate <= init_carr_q;
      lost_q <= 1'b0;
      coast_out_q <= 1'b0;
    end else if (phase_q == RUN && !is_init_q && step_q == StepNull && null_now) begin
      update_q.ch <= job_q.ch;
      update_q.gen <= job_q.gen;
      update_q.write <= 1'b1;
      update_q.ctl <= job_q.ctl;
      if (!(stale_q || state_q.gen != job_q.gen || job_q.null_disc)) update_q.ctl.mode <= MODE_OPEN;
      lost_q <= 1'b0;
      coast_out_q <= 1'b0;
    end else if (phase_q == RUN && step_q == StepDone) begin
      update_q.ch <= job_q.ch;
      update_q.gen <= job_q.gen;
      update_q.write <= 1'b1;
      update_q.ctl <= job_q.ctl;
      update_q.ctl.mode <= mode_new;
      update_q.ctl.carr_rate <= carr_new;
      update_q.ctl.code_rate <= code_new;
      update_q.ctl.sc_offset <= sc_new;
      lost_q <= lock_lost;
      coast_out_q <= coast_timeout;
    end
  end

  assign update.valid = phase_q == OFFER && rst_n;
  assign update.update = update_q;
  assign irq_lock = update.valid && update.ready && lost_q;
  assign irq_coast_timeout = update.valid && update.ready && coast_out_q;

endmodule
