module rb_lane_finish
  import rb_pkg::*;
  import rb_lane_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // set-up fields unused
    input  job_t         job,
    input  lane_setup_t  setup,
    // verilator lint_on UNUSEDSIGNAL
    input  pass_result_t lobe0,
    input  pass_result_t lobe1,
    input  lfsr_states_t lfsr,
    output writeback_t   wb,
    output dump_t        dump,
    output logic         boundary
);

  localparam logic signed [SUM_W:0] SUM_MAX = 33'sh0_7FFF_FFFF;
  localparam logic signed [SUM_W:0] SUM_MIN = 33'sh1_8000_0000;

  pass_result_t               result          [N_LOBES];
  lobe_sums_t                 sums_in;
  lobe_sums_t                 closed;
  lobe_sums_t                 opened;
  logic         [N_LOBES-1:0] clamped;
  logic         [N_LOBES-1:0] saturated_in;
  logic         [N_LOBES-1:0] saturated;
  logic                       overrun_in;
  logic                       overrun_pre;
  logic                       overrun_post;
  logic                       sync_pending_in;

  assign result[0] = lobe0;
  assign result[1] = lobe1;
  assign boundary = setup.boundary;

  // an alignment discards the partial integration, and the sums of an aligned job arrive
  // cleared already
  assign sums_in = job.dyn.sums;
  assign saturated_in = setup.aligned ? '0 : job.dyn.nco.saturated;
  assign overrun_in = setup.aligned ? 1'b0 : job.dyn.nco.overrun;
  assign sync_pending_in = setup.aligned || job.dyn.nco.sync_pending;

  assign overrun_pre = lobe0.overrun_pre || lobe1.overrun_pre;
  assign overrun_post = lobe0.overrun_post || lobe1.overrun_post;

  // saturating integration sums
  always_comb begin
    logic signed [SUM_W:0] total;
    clamped = '0;
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      for (int tap = 0; tap < N_TAPS; tap++) begin
        for (int part = 0; part < 2; part++) begin
          total = (part == 0) ? $signed({sums_in[lobe][tap].i[SUM_W-1], sums_in[lobe][tap].i}) :
              $signed({sums_in[lobe][tap].q[SUM_W-1], sums_in[lobe][tap].q});
          total = total + (SUM_W + 1)'($signed(result[lobe].pre[tap][part]));
          if (total > SUM_MAX) begin
            total = SUM_MAX;
            clamped[lobe] = 1'b1;
          end else if (total < SUM_MIN) begin
            total = SUM_MIN;
            clamped[lobe] = 1'b1;
          end
          if (part == 0) begin
            closed[lobe][tap].i = total[SUM_W-1:0];
            opened[lobe][tap].i = SUM_W'($signed(result[lobe].post[tap][part]));
          end else begin
            closed[lobe][tap].q = total[SUM_W-1:0];
            opened[lobe][tap].q = SUM_W'($signed(result[lobe].post[tap][part]));
          end
        end
      end
    end
    saturated = saturated_in | clamped;
  end

  // writeback
  always_comb begin
    wb = '0;
    wb.ch = job.ch;
    wb.gen = job.gen;
    wb.chunk = job.chunk;
    wb.boundary = setup.boundary;
    wb.overrun = lobe0.overrun_any || lobe1.overrun_any;
    wb.dyn.lfsr = lfsr;

    wb.dyn.nco = job.dyn.nco;
    wb.dyn.nco.carr_phase = setup.theta_end;
    wb.dyn.nco.carr_cycles = setup.cycles_end;
    wb.dyn.nco.code_idx = setup.idx_end;
    wb.dyn.nco.code_frac = setup.frac_end;
    wb.dyn.nco.epoch = setup.epoch_end;
    wb.dyn.nco.sec_idx = setup.sec_end;
    wb.dyn.nco.sync_toggle = job.ctl.sync_toggle;

    if (setup.boundary) begin
      wb.dyn.sums = opened;
      wb.dyn.nco.saturated = '0;
      wb.dyn.nco.overrun = overrun_post;
      wb.dyn.nco.sync_pending = 1'b0;
    end else begin
      wb.dyn.sums = closed;
      wb.dyn.nco.saturated = saturated;
      wb.dyn.nco.overrun = overrun_in || overrun_pre;
      wb.dyn.nco.sync_pending = sync_pending_in;
    end
  end

  // dump of the closed integration
  always_comb begin
    dump = '0;
    dump.ch = job.ch;
    dump.gen = job.gen;
    dump.split = job.cfg.lane.split;
    dump.lobe_ratio = job.cfg.lane.lobe_ratio;
    dump.int_len = job.cfg.lane.int_len;
    dump.sec_base = job.cfg.lane.sec[CODE_LOBE0_PILOT].base;
    dump.sec_len = job.cfg.lane.sec[CODE_LOBE0_PILOT].len;
    dump.sym = job.cfg.lane.sym;
    dump.bit_win = job.cfg.lane.bit_win;
    dump.sec_win = job.cfg.lane.sec_win;
    dump.data_en = job.cfg.lane.data_en;
    dump.data_sec[0] = job.cfg.lane.sec[CODE_LOBE0_DATA].len != '0;
    dump.data_sec[1] = job.cfg.lane.sec[CODE_LOBE1_DATA].len != '0;
    dump.saturated = saturated;
    dump.overrun = overrun_in || overrun_pre;
    dump.sync_applied = sync_pending_in;
    dump.sec_idx = setup.sec_start;
    dump.ctl = job.ctl;
    dump.cfg = job.cfg.loop;
    dump.sums = closed;

    // a wrap that only the written-back phase shows closes at the next chunk's sample 0
    if (lobe0.wrap_seen) begin
      dump.chunk = job.chunk;
      dump.offset = lobe0.wrap_offset;
      dump.code_idx = lobe0.wrap_idx;
      dump.code_frac = lobe0.wrap_frac;
    end else begin
      dump.chunk = job.chunk + 1'b1;
      dump.offset = '0;
      dump.code_idx = setup.idx_end;
      dump.code_frac = setup.frac_end;
    end
  end

endmodule
