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
  localparam int Low = 25;
  localparam int High = Wide - Low;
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

  // sum halves
  function automatic logic [Low:0] low_sum(input logic [Low-1:0] left, input logic [Low-1:0] right);
    return {1'b0, left} + {1'b0, right};
  endfunction

  function automatic logic [High-1:0] high_sum(input logic [High-1:0] left,
                                               input logic [High-1:0] right, input logic carry);
    return left + right + High'(carry);
  endfunction

  // a 50-bit sum is outside the 48-bit range when its top three bits differ
  function automatic logic overflow48(input logic [2:0] top);
    return top != 3'b000 && top != 3'b111;
  endfunction

  function automatic logic signed [Wide-1:0] sat48(input logic signed [Wide-1:0] value);
    if (!overflow48(value[Wide-1:Wide-3])) return value;
    return value[Wide-1] ? Min48 : Max48;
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
  logic signed [47:0] vel_new_q;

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
      ram_wdata.vel = vel_new_q;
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
  // sums wider than 32 bits are split at bit Low. The low half and its carry are registered one
  // step ahead of the high half, which lets a chain of sums still advance one step per add.
  logic [Low-1:0] acc_low_q;
  logic acc_carry_q;
  logic [High-1:0] acc_high_q;
  logic [Low-1:0] vel_low_q;
  logic vel_carry_q;
  logic [High-1:0] vel_high_q;
  logic [High-1:0] hold_q;
  logic signed [Wide-1:0] pll_term_q;
  logic signed [Wide-1:0] dll_term_q;
  logic [High-1:0] vel_top;
  logic [High-1:0] vel_top_q;
  logic vel_over_q;
  logic [Low-1:0] rate_low_q;
  logic rate_carry_q;
  logic [Low-1:0] max_low_q;
  logic max_carry_q;
  logic signed [Wide-1:0] rate_sum;
  logic [Low-1:0] base_low_q;
  logic base_carry_q;
  logic [High-1:0] base_high_q;
  logic [Low-1:0] code_low_q;
  logic code_carry_q;
  logic signed [33:0] cross_q;
  logic signed [33:0] upper_q;
  logic signed [Wide-1:0] acc_state;
  logic signed [Wide-1:0] vel_state;
  logic signed [Wide-1:0] nominal;
  logic signed [Wide-1:0] product_wide;
  logic signed [Wide-1:0] upper_shifted;
  logic signed [Wide-1:0] code_sum;

  assign acc_state = Wide'(state_q.acc);
  assign vel_state = Wide'(state_q.vel);
  assign nominal = $signed(Wide'({1'b0, job_q.cfg.code_rate_nominal}));
  assign product_wide = Wide'(product_q);
  assign upper_shifted = Wide'(upper_q >>> 16);
  assign vel_top = high_sum(vel_high_q, acc_new_q[Wide-1:Low], vel_carry_q);

  // the carrier sum is formed for each saturation outcome of w', which is settled a step too late
  always_comb begin
    if (!vel_over_q) begin
      rate_sum = {high_sum(vel_top_q, pll_term_q[Wide-1:Low], rate_carry_q), rate_low_q};
    end else if (!vel_top_q[High-1]) begin
      rate_sum = {high_sum(Max48[Wide-1:Low], pll_term_q[Wide-1:Low], max_carry_q), max_low_q};
    end else begin
      rate_sum = {high_sum(Min48[Wide-1:Low], pll_term_q[Wide-1:Low], 1'b0), pll_term_q[Low-1:0]};
    end
  end

  assign code_sum = {high_sum(base_high_q, upper_shifted[Wide-1:Low], code_carry_q), code_low_q};

  always_ff @(posedge clk) begin
    unique case (step_q)
      5'd4: begin
        {acc_carry_q, acc_low_q} <= low_sum(acc_state[Low-1:0], term_q[Low-1:0]);
        hold_q <= term_q[Wide-1:Low];
      end
      5'd5: begin
        acc_high_q <= high_sum(acc_state[Wide-1:Low], hold_q, acc_carry_q);
        {acc_carry_q, acc_low_q} <= low_sum(acc_low_q, term_q[Low-1:0]);
        hold_q <= term_q[Wide-1:Low];
      end
      5'd6: begin
        acc_new_q <= sat48({high_sum(acc_high_q, hold_q, acc_carry_q), acc_low_q});
        {vel_carry_q, vel_low_q} <= low_sum(vel_state[Low-1:0], term_q[Low-1:0]);
        hold_q <= term_q[Wide-1:Low];
      end
      5'd7: begin
        vel_high_q <= high_sum(vel_state[Wide-1:Low], hold_q, vel_carry_q);
        {vel_carry_q, vel_low_q} <= low_sum(vel_low_q, term_q[Low-1:0]);
        hold_q <= term_q[Wide-1:Low];
      end
      5'd8: begin
        vel_high_q <= high_sum(vel_high_q, hold_q, vel_carry_q);
        {vel_carry_q, vel_low_q} <= low_sum(vel_low_q, acc_new_q[Low-1:0]);
        pll_term_q <= term_q;
      end
      5'd9: begin
        vel_new_q <= 48'(sat48({vel_top, vel_low_q}));
        vel_top_q <= vel_top;
        vel_over_q <= overflow48(vel_top[High-1:High-3]);
        {rate_carry_q, rate_low_q} <= low_sum(vel_low_q, pll_term_q[Low-1:0]);
        {max_carry_q, max_low_q} <= low_sum(Max48[Low-1:0], pll_term_q[Low-1:0]);
        dll_term_q <= term_q;
      end
      5'd10: begin
        if (!overflow48(rate_sum[Wide-1:Wide-3])) rate_new_q <= rate_sum[47:16];
        else if (rate_sum[Wide-1]) rate_new_q <= 32'sh8000_0000;
        else rate_new_q <= 32'sh7fff_ffff;
        {base_carry_q, base_low_q} <= low_sum(nominal[Low-1:0], dll_term_q[Low-1:0]);
      end
      5'd11:   base_high_q <= high_sum(nominal[Wide-1:Low], dll_term_q[Wide-1:Low], base_carry_q);
      5'd13:   upper_q <= 34'(product_q[31:16]);
      5'd14:   cross_q <= product_q;
      5'd15:   cross_q <= cross_q + product_q;
      5'd16: begin
        upper_q <= upper_q + cross_q;
        {base_carry_q, base_low_q} <= low_sum(base_low_q, product_wide[Low-1:0]);
        hold_q <= product_wide[Wide-1:Low];
      end
      5'd17: begin
        base_high_q <= high_sum(base_high_q, hold_q, base_carry_q);
        {code_carry_q, code_low_q} <= low_sum(base_low_q, upper_shifted[Low-1:0]);
      end
      default: ;
    endcase
  end

  // update register
  nco_update_t update_q;
  logic [RATE_W-1:0] code_new;

  always_comb begin
    if (code_sum < 0) code_new = '0;
    else if (code_sum > Wide'(MaxCodeRate)) code_new = MaxCodeRate;
    else code_new = code_sum[31:0];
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
