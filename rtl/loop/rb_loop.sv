module rb_loop
  import rb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    rb_disc_if.loop disc,
    rb_nco_update_if.loop update,
    rb_init_if.loop init
);

  localparam int StateDepth = 128;
  localparam int StateWidth = 128;
  localparam int Wide = 50;
  localparam int StepDone = 18;
  localparam logic signed [Wide-1:0] Max48 = Wide'({1'b0, {47{1'b1}}});
  localparam logic signed [Wide-1:0] Min48 = -Wide'({1'b1, {47{1'b0}}});
  localparam logic [RATE_W-1:0] MaxCodeRate = 32'h4000_0000;

  typedef enum logic [1:0] {
    IDLE,
    RUN,
    OFFER
  } phase_t;

  typedef struct packed {
    logic [StateWidth-99:0] unused;
    logic [GEN_W-1:0]       gen;
    logic signed [47:0]     vel;
    logic signed [47:0]     acc;
  } state_t;

  function automatic logic signed [Wide-1:0] sat48(input logic signed [Wide-1:0] value);
    if (value > Max48) return Max48;
    if (value < Min48) return Min48;
    return value;
  endfunction

  // gain product scaled by 2^(12 - shift)
  function automatic logic signed [Wide-1:0] scale(input logic signed [33:0] product,
                                                   input logic [4:0] shift);
    logic signed [Wide-1:0] wide;
    wide = Wide'(product);
    if (shift <= 5'd12) return wide <<< (5'd12 - shift);
    return wide >>> (shift - 5'd12);
  endfunction

  // request in progress
  phase_t phase_q;
  logic [4:0] step_q;
  logic is_init_q;
  logic is_null_q;
  // verilator lint_off UNUSEDSIGNAL
  // the set is held whole; the detector fields serve the later mode logic
  disc_t job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [CH_W-1:0] init_ch_q;
  logic [GEN_W-1:0] init_gen_q;
  logic signed [RATE_W-1:0] init_carr_q;
  logic [RATE_W-1:0] init_code_q;
  logic take_init;
  logic take_disc;

  assign take_init  = phase_q == IDLE && init.valid && rst_n;
  assign take_disc  = phase_q == IDLE && !init.valid && disc.valid && rst_n;
  assign init.ready = take_init;
  assign disc.ready = take_disc;

  always_ff @(posedge clk) begin
    if (take_disc) job_q <= disc.disc;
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
  state_t ram_wdata;
  logic [StateWidth-1:0] ram_rdata;
  // verilator lint_off UNUSEDSIGNAL
  // spare bits of the state word
  state_t state_q;
  // verilator lint_on UNUSEDSIGNAL
  logic stale_q;
  logic signed [Wide-1:0] acc_new_q;
  logic signed [Wide-1:0] vel_new_q;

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

  assign init_write   = phase_q == RUN && is_init_q && step_q == 5'd1;
  assign closed_write = phase_q == RUN && !is_init_q && !is_null_q && step_q == 5'(StepDone);

  always_comb begin
    ram_wdata = '0;
    if (init_write) begin
      ram_wdata.gen = init_gen_q;
      ram_wdata.vel = {init_carr_q, 16'd0};
      ram_wdata.acc = '0;
      ram_addr = init_ch_q;
    end else if (closed_write) begin
      ram_wdata.gen = job_q.gen;
      ram_wdata.vel = vel_new_q[47:0];
      ram_wdata.acc = acc_new_q[47:0];
      ram_addr = job_q.ch;
    end else begin
      ram_addr = disc.disc.ch;
    end
    ram_we = init_write || closed_write;
    ram_en = ram_we || take_disc;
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
    if (phase_q == RUN && step_q == 5'd1) begin
      state_q <= state_t'(ram_rdata);
      stale_q <= !initialized_q[job_q.ch];
    end
  end

  logic null_now;

  assign null_now = stale_q || state_q.gen != job_q.gen || job_q.null_disc || !job_q.cfg.loop_closed;

  // shared multiplier
  logic signed [16:0] mul_a_q;
  logic signed [16:0] mul_b_q;
  logic [4:0] mul_shift_q;
  logic signed [33:0] product_q;
  logic [4:0] product_shift_q;
  logic signed [Wide-1:0] term_q;
  logic signed [16:0] operand_a;
  logic signed [16:0] operand_b;
  logic [4:0] operand_shift;
  logic signed [RATE_W-1:0] rate_new_q;

  function automatic logic signed [16:0] gain_mantissa(input logic [10:0] mantissa);
    return {6'd0, mantissa};
  endfunction

  always_comb begin
    operand_a = '0;
    operand_b = '0;
    operand_shift = '0;
    unique case (step_q)
      5'd1: begin
        operand_a = gain_mantissa(job_q.cfg.pll_k3[10:0]);
        operand_b = 17'(job_q.pll_disc);
        operand_shift = job_q.cfg.pll_k3[15:11];
      end
      5'd2: begin
        operand_a = gain_mantissa(job_q.cfg.fll_k2[10:0]);
        operand_b = 17'(job_q.fll_disc);
        operand_shift = job_q.cfg.fll_k2[15:11];
      end
      5'd3: begin
        operand_a = gain_mantissa(job_q.cfg.pll_k2[10:0]);
        operand_b = 17'(job_q.pll_disc);
        operand_shift = job_q.cfg.pll_k2[15:11];
      end
      5'd4: begin
        operand_a = gain_mantissa(job_q.cfg.fll_k1[10:0]);
        operand_b = 17'(job_q.fll_disc);
        operand_shift = job_q.cfg.fll_k1[15:11];
      end
      5'd5: begin
        operand_a = gain_mantissa(job_q.cfg.pll_k1[10:0]);
        operand_b = 17'(job_q.pll_disc);
        operand_shift = job_q.cfg.pll_k1[15:11];
      end
      5'd6: begin
        operand_a = gain_mantissa(job_q.cfg.dll_k1[10:0]);
        operand_b = 17'(job_q.code_disc);
        operand_shift = job_q.cfg.dll_k1[15:11];
      end
      5'd11: begin
        operand_a = {1'b0, rate_new_q[15:0]};
        operand_b = {1'b0, job_q.cfg.carrier_to_code[15:0]};
      end
      5'd12: begin
        operand_a = {1'b0, rate_new_q[15:0]};
        operand_b = {1'b0, job_q.cfg.carrier_to_code[31:16]};
      end
      5'd13: begin
        operand_a = 17'($signed(rate_new_q[31:16]));
        operand_b = {1'b0, job_q.cfg.carrier_to_code[15:0]};
      end
      5'd14: begin
        operand_a = 17'($signed(rate_new_q[31:16]));
        operand_b = {1'b0, job_q.cfg.carrier_to_code[31:16]};
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    mul_a_q <= operand_a;
    mul_b_q <= operand_b;
    mul_shift_q <= operand_shift;
    product_q <= 34'(mul_a_q) * 34'(mul_b_q);
    product_shift_q <= mul_shift_q;
    term_q <= scale(product_q, product_shift_q);
  end

  // loop filter sums
  logic signed [Wide-1:0] acc_sum_q;
  logic signed [Wide-1:0] vel_sum_q;
  logic signed [Wide-1:0] rate_sum_q;
  logic signed [Wide-1:0] dll_term_q;
  logic signed [Wide-1:0] pll_term_q;
  logic signed [33:0] cross_q;
  logic signed [33:0] upper_q;
  logic signed [33:0] aid_q;
  logic signed [Wide-1:0] code_sum_q;
  logic signed [Wide-1:0] rate_shifted;

  logic signed [33:0] aid_total;

  assign rate_shifted = rate_sum_q >>> 16;
  assign aid_total = aid_q + (upper_q >>> 16);

  always_ff @(posedge clk) begin
    unique case (step_q)
      5'd4: acc_sum_q <= Wide'(state_q.acc) + term_q;
      5'd5: acc_new_q <= sat48(acc_sum_q + term_q);
      5'd6: vel_sum_q <= Wide'(state_q.vel) + term_q;
      5'd7: vel_sum_q <= vel_sum_q + term_q;
      5'd8: begin
        vel_new_q  <= sat48(vel_sum_q + acc_new_q);
        pll_term_q <= term_q;
      end
      5'd9: begin
        rate_sum_q <= vel_new_q + pll_term_q;
        dll_term_q <= term_q;
      end
      5'd10: begin
        if (rate_shifted > Wide'(32'sh7fff_ffff)) rate_new_q <= 32'sh7fff_ffff;
        else if (rate_shifted < -Wide'(33'sh0_8000_0000)) rate_new_q <= 32'sh8000_0000;
        else rate_new_q <= rate_shifted[31:0];
      end
      5'd13: upper_q <= 34'(product_q[31:16]);
      5'd14: cross_q <= product_q;
      5'd15: cross_q <= cross_q + product_q;
      5'd16: begin
        upper_q <= upper_q + cross_q;
        aid_q   <= product_q;
      end
      5'd17:
      code_sum_q <= $signed(
          Wide'({1'b0, job_q.cfg.code_rate_nominal})
      ) + Wide'(aid_total) + dll_term_q;
      default: ;
    endcase
  end

  // update register
  nco_update_t update_q;
  logic [RATE_W-1:0] code_new;

  always_comb begin
    if (code_sum_q < 0) code_new = '0;
    else if (code_sum_q > Wide'(MaxCodeRate)) code_new = MaxCodeRate;
    else code_new = code_sum_q[31:0];
  end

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
            step_q <= 5'd1;
            is_init_q <= take_init;
            is_null_q <= 1'b0;
          end
        end
        RUN: begin
          step_q <= step_q + 5'd1;
          if (is_init_q && step_q == 5'd1) phase_q <= OFFER;
          if (!is_init_q && step_q == 5'd2 && null_now) begin
            is_null_q <= 1'b1;
            phase_q   <= OFFER;
          end
          if (step_q == 5'(StepDone)) phase_q <= OFFER;
        end
        default: begin
          if (update.ready) phase_q <= IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == RUN && is_init_q && step_q == 5'd1) begin
      update_q <= '0;
      update_q.ch <= init_ch_q;
      update_q.gen <= init_gen_q;
      update_q.write <= 1'b1;
      update_q.ctl.mode <= MODE_CODE_ONLY;
      update_q.ctl.code_rate <= init_code_q;
      update_q.ctl.carr_rate <= init_carr_q;
    end else if (phase_q == RUN && !is_init_q && step_q == 5'd2 && null_now) begin
      update_q.ch <= job_q.ch;
      update_q.gen <= job_q.gen;
      update_q.write <= 1'b1;
      update_q.ctl <= job_q.ctl;
      if (!(stale_q || state_q.gen != job_q.gen || job_q.null_disc)) update_q.ctl.mode <= MODE_OPEN;
    end else if (phase_q == RUN && step_q == 5'(StepDone)) begin
      update_q.ch <= job_q.ch;
      update_q.gen <= job_q.gen;
      update_q.write <= 1'b1;
      update_q.ctl <= job_q.ctl;
      update_q.ctl.mode <= MODE_PLL;
      update_q.ctl.carr_rate <= rate_new_q;
      update_q.ctl.code_rate <= code_new;
    end
  end

  assign update.valid  = phase_q == OFFER && rst_n;
  assign update.update = update_q;

endmodule
