module rb_acq_snap
  import rb_pkg::*;
  import rb_acq_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // own search fields only
    input  acq_cfg_t                                 cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                     start,
    input  logic                                     abort_req,
           rb_ring_rd_if.requester                   ring,
           rb_ring_status_if.user                    status,
    output logic                                     finished,
    output logic                                     lost,
    output logic                                     active,
    output logic                   [   SCOUNT_W-1:0] first_sample,
    output stream_t                                  first_stream,
    input  logic                                     search_en,
    input  logic                   [SNAP_WORD_W-2:0] search_addr,
    output logic                   [RING_WORD_W-1:0] search_data
);

  localparam int unsigned RingWordsW = 16;
  localparam int unsigned Credits = 2;
  localparam int unsigned CreditW = 2;
  localparam int unsigned LaneW = 5;

  typedef enum logic [1:0] {
    SNAP_IDLE  = 2'd0,
    SNAP_READ  = 2'd1,
    SNAP_DRAIN = 2'd2
  } snap_state_t;

  snap_state_t state_q;
  stream_t stream_q;
  logic [WPOS_W-1:0] next_wpos_q;
  logic [RingWordsW-1:0] requests_left_q;
  logic [CreditW-1:0] outstanding_q;
  logic [CreditW-1:0] buffered_q;
  logic failed_q;
  logic stopping_q;
  logic [WPOS_W-1:0] written_words;
  logic band_restart;
  logic issue;
  logic held_q;
  logic stored_done;

  assign written_words = status.written[stream_q][SCOUNT_W-1:WORD_SAMPLES_LOG2];
  assign band_restart = stream_q == STREAM_L1 ? status.restart[BAND_L1] : status.restart[BAND_E5];
  // request held until taken
  assign issue = held_q || (state_q == SNAP_READ && !stopping_q && requests_left_q != '0 &&
      CreditW'(outstanding_q + buffered_q) < CreditW'(Credits) && written_words > next_wpos_q &&
      written_words >= WPOS_W'(WORD_SAMPLES));

  assign ring.req_valid = issue;
  assign ring.req_stream = stream_q;
  assign ring.req_wpos = next_wpos_q;

  // word buffer, two entries
  logic [RING_WORD_W-1:0] word_q[Credits];
  logic word_head_q;
  logic word_tail_q;
  logic [LaneW-1:0] lane_q;
  logic pop;
  logic taken;
  logic keep;
  logic processing;

  assign taken = ring.req_valid && ring.req_ready;
  assign keep  = ring.resp_valid && !ring.resp_overrun && !stopping_q;

  always_ff @(posedge clk) begin
    if (ring.resp_valid) word_q[word_tail_q] <= ring.resp_data;
  end

  // request and response accounting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SNAP_IDLE;
      stream_q <= STREAM_L1;
      next_wpos_q <= '0;
      requests_left_q <= '0;
      outstanding_q <= '0;
      buffered_q <= '0;
      failed_q <= 1'b0;
      stopping_q <= 1'b0;
      held_q <= 1'b0;
      word_head_q <= 1'b0;
      word_tail_q <= 1'b0;
      first_sample <= '0;
    end else begin
      held_q <= issue && !ring.req_ready;
      outstanding_q <= outstanding_q + CreditW'(taken) - CreditW'(ring.resp_valid);
      buffered_q <= buffered_q + CreditW'(keep) - CreditW'(pop);
      if (keep) word_tail_q <= !word_tail_q;
      if (pop) word_head_q <= !word_head_q;
      if (taken) begin
        next_wpos_q <= next_wpos_q + 1'b1;
        requests_left_q <= requests_left_q - 1'b1;
      end
      unique case (state_q)
        SNAP_IDLE: begin
          if (start) begin
            state_q <= SNAP_READ;
            stream_q <= stream_t'(cfg.stream);
            next_wpos_q <= status.written[cfg.stream][SCOUNT_W-1:WORD_SAMPLES_LOG2];
            first_sample <= {
              status.written[cfg.stream][SCOUNT_W-1:WORD_SAMPLES_LOG2], WORD_SAMPLES_LOG2'(0)
            };
            requests_left_q <= RingWordsW'(cfg.decim + 1'b1) * RingWordsW'(stored_words(cfg.words));
            failed_q <= 1'b0;
            stopping_q <= 1'b0;
            word_head_q <= 1'b0;
            word_tail_q <= 1'b0;
            buffered_q <= '0;
          end
        end
        SNAP_READ: begin
          if ((ring.resp_valid && ring.resp_overrun) || band_restart) failed_q <= 1'b1;
          if ((ring.resp_valid && ring.resp_overrun) || band_restart || abort_req)
            stopping_q <= 1'b1;
          if (stopping_q || stored_done) state_q <= SNAP_DRAIN;
        end
        default: begin
          if (finished) state_q <= SNAP_IDLE;
        end
      endcase
    end
  end

  function automatic logic [SNAP_WORD_W-1:0] stored_words(input logic [SNAP_WORD_W-1:0] words);
    return words == '0 ? SNAP_WORD_W'(SNAP_WORDS) : words;
  endfunction

  // mixing, one sample a cycle
  logic [SNAP_FREQ_W-1:0] psi_q;
  logic [DECIM_W-1:0] decim_count_q;
  logic [RING_WORD_W-1:0] head_word;
  logic [CSAMPLE_W-1:0] sample;
  logic mix_valid_q;
  logic mix_first_q;
  logic mix_last_q;
  logic signed [LEVEL_W-1:0] level_i_q;
  logic signed [LEVEL_W-1:0] level_q_q;
  logic signed [TRIG_W-1:0] cos_q;
  logic signed [TRIG_W-1:0] sin_q;
  logic prod_valid_q;
  logic prod_first_q;
  logic prod_last_q;
  logic signed [MIXED_W-1:0] prod_ic_q;
  logic signed [MIXED_W-1:0] prod_qs_q;
  logic signed [MIXED_W-1:0] prod_qc_q;
  logic signed [MIXED_W-1:0] prod_is_q;
  logic acc_done_q;
  logic signed [DECIM_SUM_W-1:0] acc_i_q;
  logic signed [DECIM_SUM_W-1:0] acc_q_q;
  logic code_valid_q;
  logic [CSAMPLE_W-1:0] code_q;
  logic [LaneW-1:0] out_lane_q;
  logic [CSAMPLE_W-1:0] out_word_q[WORD_SAMPLES-1];
  logic [SNAP_WORD_W-1:0] stored_q;
  logic store;
  logic [RING_WORD_W-1:0] store_data;

  assign processing = buffered_q != '0 && !stopping_q && state_q != SNAP_IDLE;
  assign pop = processing && lane_q == '1;
  assign head_word = word_q[word_head_q];
  assign sample = head_word[lane_q*CSAMPLE_W+:CSAMPLE_W];
  assign stored_done = stored_q == stored_words(cfg.words);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_q <= '0;
      psi_q <= '0;
      decim_count_q <= '0;
      mix_valid_q <= 1'b0;
      prod_valid_q <= 1'b0;
      acc_done_q <= 1'b0;
      code_valid_q <= 1'b0;
    end else begin
      mix_valid_q <= 1'b0;
      if (start) begin
        lane_q <= '0;
        psi_q <= '0;
        decim_count_q <= '0;
      end else if (processing) begin
        lane_q <= lane_q + 1'b1;
        psi_q <= psi_q + cfg.freq;
        decim_count_q <= decim_count_q == cfg.decim ? '0 : decim_count_q + 1'b1;
        mix_valid_q <= 1'b1;
      end
      prod_valid_q <= mix_valid_q;
      acc_done_q   <= prod_valid_q && prod_last_q;
      code_valid_q <= acc_done_q;
    end
  end

  // mix, decimate and requantize
  always_ff @(posedge clk) begin
    logic [2*TRIG_W-1:0] trig_pair;
    trig_pair = trig(psi_q[SNAP_FREQ_W-1-:TRIG_PHASES_LOG2]);
    mix_first_q <= decim_count_q == '0;
    mix_last_q <= decim_count_q == cfg.decim;
    level_i_q <= {sample[SAMPLE_W-1:0], 1'b1};
    level_q_q <= {sample[CSAMPLE_W-1:SAMPLE_W], 1'b1};
    cos_q <= trig_pair[2*TRIG_W-1:TRIG_W];
    sin_q <= trig_pair[TRIG_W-1:0];
    prod_first_q <= mix_first_q;
    prod_last_q <= mix_last_q;
    prod_ic_q <= MIXED_W'(level_i_q * cos_q);
    prod_qs_q <= MIXED_W'(level_q_q * sin_q);
    prod_qc_q <= MIXED_W'(level_q_q * cos_q);
    prod_is_q <= MIXED_W'(level_i_q * sin_q);
    if (prod_valid_q) begin
      acc_i_q <= (prod_first_q ? '0 : acc_i_q) + DECIM_SUM_W'(prod_ic_q) + DECIM_SUM_W'(prod_qs_q);
      acc_q_q <= (prod_first_q ? '0 : acc_q_q) + DECIM_SUM_W'(prod_qc_q) - DECIM_SUM_W'(prod_is_q);
    end
    code_q <= {requantize(acc_q_q, cfg.shift), requantize(acc_i_q, cfg.shift)};
  end

  function automatic logic [SAMPLE_W-1:0] requantize(input logic signed [DECIM_SUM_W-1:0] value,
                                                     input logic [SNAP_SHIFT_W-1:0] shift);
    logic signed [DECIM_SUM_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > $signed(DECIM_SUM_W'(7))) return SAMPLE_W'(7);
    if (shifted < -$signed(DECIM_SUM_W'(8))) return SAMPLE_W'(-8);
    return shifted[SAMPLE_W-1:0];
  endfunction

  // sample memory packing
  assign store = code_valid_q && out_lane_q == '1;

  always_comb begin
    for (int index = 0; index < int'(WORD_SAMPLES) - 1; index++) begin
      store_data[index*CSAMPLE_W+:CSAMPLE_W] = out_word_q[index];
    end
    store_data[RING_WORD_W-1-:CSAMPLE_W] = code_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_lane_q <= '0;
      stored_q   <= '0;
    end else if (start) begin
      out_lane_q <= '0;
      stored_q   <= '0;
    end else if (code_valid_q) begin
      out_lane_q <= out_lane_q + 1'b1;
      if (store) stored_q <= stored_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (code_valid_q && !store) out_word_q[out_lane_q] <= code_q;
  end

  rb_ram_sp #(
      .DEPTH(SNAP_WORDS),
      .WIDTH(RING_WORD_W)
  ) u_samples (
      .clk  (clk),
      .en   (store || search_en),
      .we   (store),
      .addr (store ? stored_q[SNAP_WORD_W-2:0] : search_addr),
      .wdata(store_data),
      .rdata(search_data)
  );

  // status
  assign finished = state_q == SNAP_DRAIN && outstanding_q == '0 && !held_q && !processing &&
      !code_valid_q && !acc_done_q && !prod_valid_q && !mix_valid_q;
  assign lost = failed_q;
  assign active = state_q != SNAP_IDLE && stream_q != STREAM_L1;
  assign first_stream = stream_q;

endmodule
