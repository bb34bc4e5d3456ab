module rb_acq_spectrum
  import rb_acq_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // own search fields only
    input  acq_cfg_t                               cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                   clear,
    input  logic                                   frame_valid,
    input  frame_t                                 frame,
    input  logic                                   fft_valid,
    input  logic     [               FFT_LOG2-1:0] fft_pos,
    input  cplx_t                                  fft_data,
    input  logic                                   acc_en,
    input  logic     [    FFT_LOG2-ACC_LANE_W-1:0] acc_addr,
    output logic     [ACC_LANES*$bits(cplx_t)-1:0] acc_data,
    output logic                                   busy,
    output logic                                   offer_valid,
    output peak_t                                  offer,
    output logic     [            POWER_SUM_W-1:0] power_sum,
    output logic     [           CELL_COUNT_W-1:0] cell_count
);

  localparam int unsigned Lanes = ACC_LANES;
  localparam int unsigned LaneW = ACC_LANE_W;
  localparam int unsigned WordW = Lanes * $bits(cplx_t);
  localparam int unsigned Words = FFT_POINTS / Lanes;
  localparam int unsigned WordAddrW = FFT_LOG2 - LaneW;
  localparam int unsigned PowerWords = WINDOW_LAGS / Lanes;
  localparam int unsigned PowerWordW = Lanes * POWER_W;
  localparam int unsigned PowerAddrW = $clog2(PowerWords / 2);
  localparam int unsigned Frames = 4;
  localparam int unsigned FrameIndexW = $clog2(Frames);
  localparam int unsigned ProductW = 2 * FFT_W;
  localparam int unsigned SumW = ProductW + 1;

  // frame descriptors
  frame_t frames_q[Frames];
  logic [FrameIndexW-1:0] frame_head_q;
  logic [FrameIndexW-1:0] frame_tail_q;
  frame_t current_q;
  frame_t current;
  logic frame_start;

  assign frame_start = fft_valid && fft_pos == '0;
  assign current = frame_start ? frames_q[frame_head_q] : current_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_head_q <= '0;
      frame_tail_q <= '0;
      current_q <= '0;
    end else begin
      if (frame_valid) frame_tail_q <= frame_tail_q + 1'b1;
      if (frame_start) begin
        frame_head_q <= frame_head_q + 1'b1;
        current_q <= frames_q[frame_head_q];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_valid) frames_q[frame_tail_q] <= frame;
  end

  // signal spectra held for replica
  logic signal_valid;
  logic replica_valid;
  logic inverse_valid;
  cplx_t gather_q[Lanes-1];
  logic [WordW-1:0] signal_word;
  logic signal_write;
  logic replica_read;
  logic [WordW-1:0] signal_rdata;

  assign signal_valid  = fft_valid && current.kind == FRAME_SIGNAL;
  assign replica_valid = fft_valid && current.kind == FRAME_REPLICA;
  assign inverse_valid = fft_valid && current.kind == FRAME_INVERSE;
  assign signal_write  = signal_valid && fft_pos[LaneW-1:0] == '1;
  assign replica_read  = replica_valid && fft_pos[LaneW-1:0] == '0;

  always_ff @(posedge clk) begin
    if (signal_valid && !signal_write) gather_q[fft_pos[LaneW-1:0]] <= fft_data;
  end

  always_comb begin
    for (int lane = 0; lane < int'(Lanes) - 1; lane++) begin
      signal_word[lane*$bits(cplx_t)+:$bits(cplx_t)] = gather_q[lane];
    end
    signal_word[WordW-1-:$bits(cplx_t)] = fft_data;
  end

  rb_ram_sp #(
      .DEPTH(Words),
      .WIDTH(WordW)
  ) u_signal (
      .clk  (clk),
      .en   (signal_write || replica_read),
      .we   (signal_write),
      .addr (fft_pos[FFT_LOG2-1:LaneW]),
      .wdata(signal_word),
      .rdata(signal_rdata)
  );

  // conjugate replica products
  logic valid_1_q;
  logic [FFT_LOG2-1:0] pos_1_q;
  logic first_1_q;
  cplx_t replica_1_q;
  logic valid_1b_q;
  logic [FFT_LOG2-1:0] pos_1b_q;
  logic first_1b_q;
  cplx_t replica_1b_q;
  cplx_t signal_1b_q;
  logic valid_2_q;
  logic [FFT_LOG2-1:0] pos_2_q;
  logic first_2_q;
  logic signed [ProductW-1:0] rr_2_q;
  logic signed [ProductW-1:0] ii_2_q;
  logic signed [ProductW-1:0] ir_2_q;
  logic signed [ProductW-1:0] ri_2_q;
  logic valid_3_q;
  logic [FFT_LOG2-1:0] pos_3_q;
  logic first_3_q;
  logic signed [SumW-1:0] re_3_q;
  logic signed [SumW-1:0] im_3_q;
  logic valid_4_q;
  logic [FFT_LOG2-1:0] pos_4_q;
  logic first_4_q;
  logic signed [SumW:0] re_4_q;
  logic signed [SumW:0] im_4_q;
  logic valid_5_q;
  logic [FFT_LOG2-1:0] pos_5_q;
  logic first_5_q;
  cplx_t product_5_q;
  cplx_t signal_lane;
  logic [SumW:0] round_bias_q;

  assign signal_lane = signal_rdata[pos_1_q[LaneW-1:0]*$bits(cplx_t)+:$bits(cplx_t)];

  // the rounding bias is decoded a cycle ahead of its add, which is safe
  // because the configuration is held from the start to the end of a search
  always_ff @(posedge clk) begin
    round_bias_q <= cfg.product_shift == '0 ? '0 : (SumW + 1)'(1) << (cfg.product_shift - 1'b1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_1_q  <= 1'b0;
      valid_1b_q <= 1'b0;
      valid_2_q  <= 1'b0;
      valid_3_q  <= 1'b0;
      valid_4_q  <= 1'b0;
      valid_5_q  <= 1'b0;
    end else begin
      valid_1_q  <= replica_valid;
      valid_1b_q <= valid_1_q;
      valid_2_q  <= valid_1b_q;
      valid_3_q  <= valid_2_q;
      valid_4_q  <= valid_3_q;
      valid_5_q  <= valid_4_q;
    end
  end

  always_ff @(posedge clk) begin
    pos_1_q <= fft_pos;
    first_1_q <= current.first_segment;
    replica_1_q <= fft_data;
    pos_1b_q <= pos_1_q;
    first_1b_q <= first_1_q;
    replica_1b_q <= replica_1_q;
    signal_1b_q <= signal_lane;
    pos_2_q <= pos_1b_q;
    first_2_q <= first_1b_q;
    rr_2_q <= signal_1b_q.re * replica_1b_q.re;
    ii_2_q <= signal_1b_q.im * replica_1b_q.im;
    ir_2_q <= signal_1b_q.im * replica_1b_q.re;
    ri_2_q <= signal_1b_q.re * replica_1b_q.im;
    pos_3_q <= pos_2_q;
    first_3_q <= first_2_q;
    re_3_q <= SumW'(rr_2_q) + SumW'(ii_2_q);
    im_3_q <= SumW'(ir_2_q) - SumW'(ri_2_q);
    pos_4_q <= pos_3_q;
    first_4_q <= first_3_q;
    re_4_q <= (SumW + 1)'(re_3_q) + $signed(round_bias_q);
    im_4_q <= (SumW + 1)'(im_3_q) + $signed(round_bias_q);
    pos_5_q <= pos_4_q;
    first_5_q <= first_4_q;
    product_5_q.re <= sat16(re_4_q >>> cfg.product_shift);
    product_5_q.im <= sat16(im_4_q >>> cfg.product_shift);
  end

  function automatic logic signed [FFT_W-1:0] sat16(input logic signed [SumW:0] value);
    if (value > $signed((SumW + 1)'(2 ** (FFT_W - 1) - 1))) return {1'b0, {(FFT_W - 1) {1'b1}}};
    if (value < -$signed((SumW + 1)'(2 ** (FFT_W - 1)))) return {1'b1, {(FFT_W - 1) {1'b0}}};
    return value[FFT_W-1:0];
  endfunction

  // coherent sum over segments
  cplx_t sum_gather_q[Lanes];
  logic sum_write_q;
  logic sum_first_q;
  logic [WordAddrW-1:0] sum_addr_q;
  logic sum_read;
  logic [WordW-1:0] sum_rdata;
  logic [WordW-1:0] sum_wdata;

  assign sum_read = valid_5_q && pos_5_q[LaneW-1:0] == LaneW'(1) && !first_5_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_write_q <= 1'b0;
    end else begin
      sum_write_q <= valid_5_q && pos_5_q[LaneW-1:0] == '1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_5_q) begin
      sum_gather_q[pos_5_q[LaneW-1:0]] <= product_5_q;
      sum_first_q <= first_5_q;
      sum_addr_q <= pos_5_q[FFT_LOG2-1:LaneW];
    end
  end

  always_comb begin
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      cplx_t old_value;
      cplx_t new_value;
      old_value = sum_rdata[lane*$bits(cplx_t)+:$bits(cplx_t)];
      if (sum_first_q) begin
        new_value = sum_gather_q[lane];
      end else begin
        new_value.re = sat16((SumW + 1)'(old_value.re) + (SumW + 1)'(sum_gather_q[lane].re));
        new_value.im = sat16((SumW + 1)'(old_value.im) + (SumW + 1)'(sum_gather_q[lane].im));
      end
      sum_wdata[lane*$bits(cplx_t)+:$bits(cplx_t)] = new_value;
    end
  end

  rb_ram_sp #(
      .DEPTH(Words),
      .WIDTH(WordW)
  ) u_sum (
      .clk  (clk),
      .en   (sum_write_q || sum_read || acc_en),
      .we   (sum_write_q),
      .addr (sum_write_q ? sum_addr_q : sum_read ? pos_5_q[FFT_LOG2-1:LaneW] : acc_addr),
      .wdata(sum_wdata),
      .rdata(sum_rdata)
  );

  assign acc_data = sum_rdata;

  // power of lags below 4096
  logic power_valid_1_q;
  logic [FFT_LOG2-2:0] index_1_q;
  logic [POWER_W-1:0] re_square_1_q;
  logic [POWER_W-1:0] im_square_1_q;
  logic power_valid_2_q;
  logic [FFT_LOG2-2:0] index_2_q;
  logic [POWER_W-1:0] power_2_q;
  // verilator lint_off UNUSEDSIGNAL
  // power path fields only
  frame_t power_frame_1_q;
  frame_t power_frame_2_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      power_valid_1_q <= 1'b0;
      power_valid_2_q <= 1'b0;
    end else begin
      power_valid_1_q <= inverse_valid && !fft_pos[0];
      power_valid_2_q <= power_valid_1_q;
    end
  end

  always_ff @(posedge clk) begin
    index_1_q <= fft_pos[FFT_LOG2-1:1];
    power_frame_1_q <= current;
    re_square_1_q <= POWER_W'(fft_data.re * fft_data.re);
    im_square_1_q <= POWER_W'(fft_data.im * fft_data.im);
    index_2_q <= index_1_q;
    power_frame_2_q <= power_frame_1_q;
    power_2_q <= re_square_1_q + im_square_1_q;
  end

  // non-coherent sum over the blocks, two banks of words by word parity so
  // that the next word is read while the last one is written
  localparam int unsigned PowerBanks = 2;

  logic [PowerBanks-1:0] bank_en;
  logic [PowerBanks-1:0] bank_we;
  logic [PowerAddrW-1:0] bank_addr[PowerBanks];
  logic [PowerWordW-1:0] bank_rdata[PowerBanks];
  logic [PowerWordW-1:0] bank_wdata;
  logic [POWER_W-1:0] power_gather_q[Lanes];
  logic power_write_q;
  logic [FFT_LOG2-LaneW-2:0] power_word_q;
  logic [FFT_LOG2-LaneW-2:0] power_word;
  logic [LaneW-1:0] power_lane;
  logic first_read;
  logic next_read;
  logic [POWER_W-1:0] old_power;
  logic [POWER_W:0] new_power_sum;
  logic [POWER_W-1:0] new_power;

  assign power_word = index_2_q[FFT_LOG2-2:LaneW];
  assign power_lane = index_2_q[LaneW-1:0];
  assign first_read = inverse_valid && fft_pos == '0 && !current.first_block;
  assign next_read = power_valid_2_q && power_lane == '0 && power_word != '1 &&
      !power_frame_2_q.first_block;
  assign old_power = bank_rdata[power_word[0]][power_lane*POWER_W+:POWER_W];
  assign new_power_sum = (POWER_W + 1)'(old_power) + (POWER_W + 1)'(power_2_q);
  assign new_power = power_frame_2_q.first_block ? power_2_q :
      new_power_sum[POWER_W] ? '1 : new_power_sum[POWER_W-1:0];

  always_comb begin
    for (int bank = 0; bank < PowerBanks; bank++) begin
      bank_we[bank]   = power_write_q && power_word_q[0] == 1'(bank);
      bank_en[bank]   = bank_we[bank];
      bank_addr[bank] = power_word_q[FFT_LOG2-LaneW-2:1];
      if (!bank_we[bank]) begin
        if (first_read && bank == 0) begin
          bank_en[bank]   = 1'b1;
          bank_addr[bank] = '0;
        end else if (next_read && power_word[0] != 1'(bank)) begin
          bank_en[bank]   = 1'b1;
          bank_addr[bank] = PowerAddrW'((power_word + 1'b1) >> 1);
        end
      end
    end
    for (int lane = 0; lane < int'(Lanes); lane++) begin
      bank_wdata[lane*POWER_W+:POWER_W] = power_gather_q[lane];
    end
  end

  for (genvar bank = 0; bank < PowerBanks; bank++) begin : g_power_bank
    rb_ram_sp #(
        .DEPTH(PowerWords / 2),
        .WIDTH(PowerWordW)
    ) u_power (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      power_write_q <= 1'b0;
    end else begin
      power_write_q <= power_valid_2_q && power_lane == '1;
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid_2_q) begin
      power_gather_q[power_lane] <= new_power;
      power_word_q <= power_word;
    end
  end

  // last block cells
  logic [WINDOW_LOG2-1:0] lag;
  logic [PERIOD_W:0] tau;

  always_comb begin
    for (int index = 0; index < int'(WINDOW_LOG2); index++) begin
      lag[index] = index_2_q[WINDOW_LOG2-1-index];
    end
  end

  assign tau = {power_frame_2_q.window, lag};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      offer_valid <= 1'b0;
    end else begin
      offer_valid <= power_valid_2_q && power_frame_2_q.last_block &&
          tau < (PERIOD_W + 1)'(cfg.period);
    end
  end

  always_ff @(posedge clk) begin
    offer <= '{
        valid: 1'b1,
        pad: 1'b0,
        hyp: power_frame_2_q.hyp[HYP_W-2:0],
        bin: power_frame_2_q.bin,
        tau: tau[PERIOD_W-1:0],
        power: new_power
    };
  end

  // power sum, split carry
  // the low word is added in two halves, each carry a cycle later, so no add spans more
  // than half the word; the sum is whole once busy falls
  localparam int unsigned PowerHalfW = POWER_W / 2;

  logic [PowerHalfW:0] half_sum;
  logic [PowerHalfW:0] upper_sum;
  logic [PowerHalfW-1:0] sum_half_q;
  logic [PowerHalfW-1:0] sum_upper_q;
  logic [POWER_SUM_W-POWER_W-1:0] sum_high_q;
  logic half_carry_q;
  logic carry_q;

  assign half_sum = (PowerHalfW + 1)'(sum_half_q) + (PowerHalfW + 1)'(offer.power[PowerHalfW-1:0]);
  assign upper_sum = (PowerHalfW + 1)'(sum_upper_q) +
      (PowerHalfW + 1)'(offer_valid ? offer.power[POWER_W-1:PowerHalfW] : '0) +
      (PowerHalfW + 1)'(half_carry_q);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sum_half_q <= '0;
      sum_upper_q <= '0;
      sum_high_q <= '0;
      half_carry_q <= 1'b0;
      carry_q <= 1'b0;
      cell_count <= '0;
    end else begin
      half_carry_q <= offer_valid && half_sum[PowerHalfW];
      carry_q <= upper_sum[PowerHalfW];
      sum_upper_q <= upper_sum[PowerHalfW-1:0];
      if (offer_valid) begin
        sum_half_q <= half_sum[PowerHalfW-1:0];
        cell_count <= cell_count + 1'b1;
      end
      if (carry_q) sum_high_q <= sum_high_q + 1'b1;
    end
  end

  assign power_sum = {sum_high_q, sum_upper_q, sum_half_q};

  assign busy = valid_1_q || valid_1b_q || valid_2_q || valid_3_q || valid_4_q || valid_5_q || sum_write_q ||
      power_valid_1_q || power_valid_2_q || power_write_q || offer_valid || half_carry_q || carry_q;

endmodule
