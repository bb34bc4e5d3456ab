module rb_meas_latch
  import rb_pkg::*;
#(
    parameter int unsigned DEPTH_LOG2 = 2
) (
    input logic clk,
    input logic rst_n,

    // member job captures
    input  logic                          capture_valid,
    output logic                          capture_room,
    input  logic    [   MEAS_EPOCH_W-1:0] capture_epoch,
    input  stream_t                       capture_stream,
    input  logic    [SAMPLE_OFFSET_W-1:0] capture_offset,
    // verilator lint_off UNUSEDSIGNAL
    input  job_t                          capture_job,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          idle,

    // extrapolated measurement
    output logic                              out_valid,
    input  logic                              out_ready,
    output logic        [           CH_W-1:0] out_ch,
    output logic        [          GEN_W-1:0] out_gen,
    output logic        [   MEAS_EPOCH_W-1:0] out_epoch,
    output logic        [        CHUNK_W-1:0] out_chunk,
    output stream_t                           out_stream,
    output logic        [SAMPLE_OFFSET_W-1:0] out_offset,
    output logic                              out_split,
    output logic                              out_wrap,
    output logic        [         TICK_W-1:0] out_carrier,
    output logic        [     CHIP_IDX_W-1:0] out_code_idx,
    output logic        [    CHIP_FRAC_W-1:0] out_code_frac,
    output logic        [     CHIP_IDX_W-1:0] out_fine_idx,
    output logic        [    CHIP_FRAC_W-1:0] out_fine_frac,
    output logic signed [         RATE_W-1:0] out_carr_rate,
    output logic        [         RATE_W-1:0] out_code_rate,
    output logic signed [    CHIP_FRAC_W-1:0] out_sc_offset,
    output logic        [        EPOCH_W-1:0] out_epoch_count,
    output logic        [      SEC_IDX_W-1:0] out_sec_idx,
    output loop_mode_t                        out_mode
);

  localparam int unsigned Depth = 1 << DEPTH_LOG2;
  localparam int unsigned Stages = 10;
  localparam int unsigned HalfW = RATE_W / 2;
  localparam int unsigned PartW = HalfW + SAMPLE_OFFSET_W;
  localparam int unsigned ProductW = RATE_W + SAMPLE_OFFSET_W;
  localparam int unsigned WholeW = ProductW - PHASE_W;
  localparam int unsigned FineIdxW = CHIP_IDX_W + 2;
  localparam int unsigned FineHalfW = CHIP_FRAC_W / 2;

  // job fields for the extrapolation
  typedef struct packed {
    logic [CH_W-1:0]               ch;
    logic [GEN_W-1:0]              gen;
    logic [MEAS_EPOCH_W-1:0]       epoch_number;
    logic [CHUNK_W-1:0]            chunk;
    stream_t                       stream;
    logic [SAMPLE_OFFSET_W-1:0]    offset;
    logic                          split;
    loop_mode_t                    mode;
    logic signed [RATE_W-1:0]      carr_rate;
    logic [RATE_W-1:0]             code_rate;
    logic signed [CHIP_FRAC_W-1:0] sc_offset;
    logic [PHASE_W-1:0]            theta;
    logic [CYCLES_W-1:0]           cycles;
    logic [CHIP_IDX_W-1:0]         idx;
    logic [CHIP_FRAC_W-1:0]        frac;
    logic [CHIP_IDX_W-1:0]         code_len;
    logic [EPOCH_W-1:0]            int_len;
    logic [EPOCH_W-1:0]            epoch;
    logic [SEC_IDX_W-1:0]          sec_idx;
    logic [SEC_LEN_W-1:0]          sec_len;
    logic                          align;
    logic signed [EPOCH_W-1:0]     epoch_delta;
    logic signed [SEC_LEN_W-1:0]   sec_delta;
  } entry_t;

  entry_t capture_entry;

  always_comb begin
    capture_entry              = '0;
    capture_entry.ch           = capture_job.ch;
    capture_entry.gen          = capture_job.gen;
    capture_entry.epoch_number = capture_epoch;
    capture_entry.chunk        = capture_job.chunk;
    capture_entry.stream       = capture_stream;
    capture_entry.offset       = capture_offset;
    capture_entry.split        = capture_job.cfg.lane.split;
    capture_entry.mode         = capture_job.ctl.mode;
    capture_entry.carr_rate    = capture_job.ctl.carr_rate;
    capture_entry.code_rate    = capture_job.ctl.code_rate;
    capture_entry.sc_offset    = capture_job.ctl.sc_offset;
    capture_entry.theta        = capture_job.dyn.nco.carr_phase;
    capture_entry.cycles       = capture_job.dyn.nco.carr_cycles;
    capture_entry.idx          = capture_job.dyn.nco.code_idx;
    capture_entry.frac         = capture_job.dyn.nco.code_frac;
    capture_entry.code_len     = capture_job.cfg.lane.code_len;
    capture_entry.int_len      = capture_job.cfg.lane.int_len;
    capture_entry.epoch        = capture_job.dyn.nco.epoch;
    capture_entry.sec_idx      = capture_job.dyn.nco.sec_idx[CODE_LOBE0_PILOT];
    capture_entry.sec_len      = capture_job.cfg.lane.sec[CODE_LOBE0_PILOT].len;
    capture_entry.align        = capture_job.ctl.sync_toggle != capture_job.dyn.nco.sync_toggle;
    capture_entry.epoch_delta  = capture_job.ctl.epoch_delta;
    capture_entry.sec_delta    = capture_job.ctl.sec_delta[CODE_LOBE0_PILOT];
  end

  // capture queue
  entry_t queue_q[Depth];
  logic [DEPTH_LOG2:0] count_q;
  logic [DEPTH_LOG2-1:0] head_q;
  logic [DEPTH_LOG2-1:0] tail_q;
  logic push;
  logic pop;
  logic advance;
  logic [Stages-1:0] valid_q;

  assign capture_room = count_q != (DEPTH_LOG2 + 1)'(Depth);
  assign push = capture_valid && capture_room;
  assign advance = !out_valid || out_ready;
  assign pop = advance && count_q != '0;
  assign idle = count_q == '0 && valid_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      if (push) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      count_q <= count_q + (DEPTH_LOG2 + 1)'(push) - (DEPTH_LOG2 + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) queue_q[tail_q] <= capture_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else if (advance) valid_q <= {valid_q[Stages-2:0], pop};
  end

  assign out_valid = valid_q[Stages-1];

  // stage 1: the queue head
  entry_t s1_q;

  always_ff @(posedge clk) begin
    if (advance) s1_q <= queue_q[head_q];
  end

  // stage 2: partial products, alignment sums
  entry_t s2_q;
  logic [PartW-1:0] s2_carr_low_q;
  logic signed [PartW-1:0] s2_carr_high_q;
  logic [PartW-1:0] s2_code_low_q;
  logic [PartW-1:0] s2_code_high_q;
  logic signed [EPOCH_W+1:0] s2_epoch_sum_q;
  logic signed [SEC_LEN_W:0] s2_sec_sum_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      s2_q <= s1_q;
      s2_carr_low_q <= s1_q.carr_rate[HalfW-1:0] * s1_q.offset;
      s2_carr_high_q <= PartW'($signed(
          s1_q.carr_rate[RATE_W-1:HalfW]
      ) * $signed(
          {1'b0, s1_q.offset}
      ));
      s2_code_low_q <= s1_q.code_rate[HalfW-1:0] * s1_q.offset;
      s2_code_high_q <= s1_q.code_rate[RATE_W-1:HalfW] * s1_q.offset;
      s2_epoch_sum_q <= $signed({2'b0, s1_q.epoch}) + (EPOCH_W + 2)'(s1_q.epoch_delta);
      s2_sec_sum_q <= $signed({2'b0, s1_q.sec_idx}) + (SEC_LEN_W + 1)'(s1_q.sec_delta);
    end
  end

  // stage 3: whole products
  entry_t s3_q;
  logic signed [ProductW-1:0] s3_carr_q;
  logic [ProductW-1:0] s3_code_q;

  function automatic logic [EPOCH_W-1:0] wrap_epoch(logic signed [EPOCH_W+1:0] value,
                                                    logic [EPOCH_W-1:0] modulus);
    logic signed [EPOCH_W+2:0] wide;
    wide = (EPOCH_W + 3)'(value);
    if (wide < 0) wide = wide + $signed({3'b0, modulus});
    else if (wide >= $signed({3'b0, modulus})) wide = wide - $signed({3'b0, modulus});
    return wide[EPOCH_W-1:0];
  endfunction

  function automatic logic [SEC_IDX_W-1:0] wrap_sec(logic signed [SEC_LEN_W:0] value,
                                                    logic [SEC_LEN_W-1:0] modulus);
    logic signed [SEC_LEN_W+1:0] wide;
    wide = (SEC_LEN_W + 2)'(value);
    if (modulus == '0) wide = '0;
    else if (wide < 0) wide = wide + $signed({2'b0, modulus});
    else if (wide >= $signed({2'b0, modulus})) wide = wide - $signed({2'b0, modulus});
    return wide[SEC_IDX_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (advance) begin
      s3_q <= s2_q;
      s3_carr_q <= {s2_carr_high_q, HalfW'(0)} + ProductW'(s2_carr_low_q);
      s3_code_q <= {s2_code_high_q, HalfW'(0)} + ProductW'(s2_code_low_q);
      if (s2_q.align) begin
        s3_q.epoch   <= wrap_epoch(s2_epoch_sum_q, s2_q.int_len);
        s3_q.sec_idx <= wrap_sec(s2_sec_sum_q, s2_q.sec_len);
      end
    end
  end

  // stage 4: offset in samples
  entry_t s4_q;
  logic signed [ProductW-1:0] s4_carr_q;
  logic [ProductW-1:0] s4_code_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      s4_q <= s3_q;
      s4_carr_q <= s3_q.stream == STREAM_E5 ? s3_carr_q : s3_carr_q >>> 1;
      s4_code_q <= s3_q.stream == STREAM_E5 ? s3_code_q : s3_code_q >> 1;
    end
  end

  // stage 5: low words
  entry_t s5_q;
  logic signed [WholeW-1:0] s5_carr_q;
  logic [WholeW-1:0] s5_code_q;
  logic [PHASE_W:0] s5_carr_low_q;
  logic [CHIP_FRAC_W:0] s5_code_low_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      s5_q <= s4_q;
      s5_carr_q <= s4_carr_q[ProductW-1:PHASE_W];
      s5_code_q <= s4_code_q[ProductW-1:CHIP_FRAC_W];
      s5_carr_low_q <= {1'b0, s4_q.theta} + {1'b0, s4_carr_q[PHASE_W-1:0]};
      s5_code_low_q <= {1'b0, s4_q.frac} + {1'b0, s4_code_q[CHIP_FRAC_W-1:0]};
    end
  end

  // stage 6: high words
  entry_t s6_q;
  logic [TICK_W-1:0] s6_carrier_q;
  logic [CHIP_FRAC_W-1:0] s6_frac_q;
  logic [CHIP_IDX_W:0] s6_idx_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      s6_q <= s5_q;
      s6_carrier_q <= {
        s5_q.cycles + CYCLES_W'(s5_carr_q) + CYCLES_W'(s5_carr_low_q[PHASE_W]),
        s5_carr_low_q[PHASE_W-1:0]
      };
      s6_frac_q <= s5_code_low_q[CHIP_FRAC_W-1:0];
      s6_idx_q <= (CHIP_IDX_W + 1)'(s5_q.idx) + (CHIP_IDX_W + 1)'(s5_code_q) +
          (CHIP_IDX_W + 1)'(s5_code_low_q[CHIP_FRAC_W]);
    end
  end

  // stage 7: epoch wrap, low half of the fine delay
  entry_t s7_q;
  logic [TICK_W-1:0] s7_carrier_q;
  logic [CHIP_FRAC_W-1:0] s7_frac_q;
  logic [CHIP_IDX_W-1:0] s7_idx_q;
  logic s7_wrap_q;
  logic [FineHalfW:0] s7_fine_half_q;
  logic wrap;
  logic [EPOCH_W:0] epoch_next;
  logic [SEC_IDX_W:0] sec_next;

  assign wrap = s6_idx_q >= (CHIP_IDX_W + 1)'(s6_q.code_len);
  assign epoch_next = (EPOCH_W + 1)'(s6_q.epoch) + (EPOCH_W + 1)'(1);
  assign sec_next = (SEC_IDX_W + 1)'(s6_q.sec_idx) + (SEC_IDX_W + 1)'(1);

  always_ff @(posedge clk) begin
    if (advance) begin
      s7_q <= s6_q;
      s7_carrier_q <= s6_carrier_q;
      s7_frac_q <= s6_frac_q;
      s7_wrap_q <= wrap;
      s7_fine_half_q <= {1'b0, s6_frac_q[FineHalfW-1:0]} + {1'b0, s6_q.sc_offset[FineHalfW-1:0]};
      s7_idx_q <= wrap ? CHIP_IDX_W'(s6_idx_q - (CHIP_IDX_W + 1)'(s6_q.code_len)) :
          CHIP_IDX_W'(s6_idx_q);
      if (wrap) begin
        s7_q.epoch <= epoch_next == (EPOCH_W + 1)'(s6_q.int_len) ? '0 : epoch_next[EPOCH_W-1:0];
        s7_q.sec_idx <= s6_q.sec_len == '0 || sec_next >= (SEC_IDX_W + 1)'(s6_q.sec_len) ?
            '0 : sec_next[SEC_IDX_W-1:0];
      end
    end
  end

  // stage 8: fine delay, high half
  entry_t s8_q;
  logic [TICK_W-1:0] s8_carrier_q;
  logic [CHIP_FRAC_W-1:0] s8_frac_q;
  logic [CHIP_IDX_W-1:0] s8_idx_q;
  logic s8_wrap_q;
  logic [CHIP_FRAC_W:0] s8_fine_low_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      s8_q <= s7_q;
      s8_carrier_q <= s7_carrier_q;
      s8_frac_q <= s7_frac_q;
      s8_idx_q <= s7_idx_q;
      s8_wrap_q <= s7_wrap_q;
      s8_fine_low_q <= {
        (FineHalfW + 1)'(s7_frac_q[CHIP_FRAC_W-1:FineHalfW]) +
            (FineHalfW + 1)'(s7_q.sc_offset[CHIP_FRAC_W-1:FineHalfW]) +
            (FineHalfW + 1)'(s7_fine_half_q[FineHalfW]),
        s7_fine_half_q[FineHalfW-1:0]
      };
    end
  end

  // stage 9: fine chip index
  // verilator lint_off UNUSEDSIGNAL
  entry_t s9_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [TICK_W-1:0] s9_carrier_q;
  logic [CHIP_FRAC_W-1:0] s9_frac_q;
  logic [CHIP_IDX_W-1:0] s9_idx_q;
  logic s9_wrap_q;
  logic [CHIP_FRAC_W-1:0] s9_fine_frac_q;
  logic signed [FineIdxW-1:0] s9_fine_idx_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      s9_q <= s8_q;
      s9_carrier_q <= s8_carrier_q;
      s9_frac_q <= s8_frac_q;
      s9_idx_q <= s8_idx_q;
      s9_wrap_q <= s8_wrap_q;
      s9_fine_frac_q <= s8_fine_low_q[CHIP_FRAC_W-1:0];
      s9_fine_idx_q <= $signed(
          FineIdxW'(s8_idx_q)
      ) + $signed(
          {FineIdxW{s8_q.sc_offset[CHIP_FRAC_W-1]}}
      ) + $signed(
          FineIdxW'(s8_fine_low_q[CHIP_FRAC_W])
      );
    end
  end

  // stage 10: fine delay wrap
  logic [CHIP_IDX_W-1:0] fine_idx;

  always_comb begin
    if (s9_fine_idx_q < 0) begin
      fine_idx = CHIP_IDX_W'(s9_fine_idx_q + $signed(FineIdxW'(s9_q.code_len)));
    end else if (s9_fine_idx_q >= $signed(FineIdxW'(s9_q.code_len))) begin
      fine_idx = CHIP_IDX_W'(s9_fine_idx_q - $signed(FineIdxW'(s9_q.code_len)));
    end else begin
      fine_idx = CHIP_IDX_W'(s9_fine_idx_q);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_ch <= s9_q.ch;
      out_gen <= s9_q.gen;
      out_epoch <= s9_q.epoch_number;
      out_chunk <= s9_q.chunk;
      out_stream <= s9_q.stream;
      out_offset <= s9_q.offset;
      out_split <= s9_q.split;
      out_wrap <= s9_wrap_q;
      out_carrier <= s9_carrier_q;
      out_code_idx <= s9_idx_q;
      out_code_frac <= s9_frac_q;
      out_fine_idx <= s9_q.split ? fine_idx : s9_idx_q;
      out_fine_frac <= s9_q.split ? s9_fine_frac_q : s9_frac_q;
      out_carr_rate <= s9_q.carr_rate;
      out_code_rate <= s9_q.code_rate;
      out_sc_offset <= s9_q.sc_offset;
      out_epoch_count <= s9_q.epoch;
      out_sec_idx <= s9_q.sec_idx;
      out_mode <= s9_q.mode;
    end
  end

endmodule
