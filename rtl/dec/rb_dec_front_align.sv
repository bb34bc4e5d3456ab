module rb_dec_front_align
  import rb_pkg::*;
  import rb_dec_pkg::*;
  import rb_dec_front_pkg::*;
(
    input dec_align_t                         info_align,
    input logic                               info_continuous,
    input logic       [DEC_PATTERN_LEN_W-1:0] info_pattern_len,
    input logic       [       DEC_MISS_W-1:0] info_miss_limit,
    input logic                               pattern_is_frame,

    input logic                polarity,
    input logic [   GEN_W-1:0] gen,
    input logic [SCOUNT_W-1:0] index,

    input logic                      match_normal,
    input logic                      match_inverted,
    input logic                      at_last,
    input logic                      at_check,
    input logic                      at_confirm,
    input logic                      at_tail,
    input logic                      lead_ok,
    input logic                      sec_match,
    input logic [DEC_SYM_ADDR_W-1:0] write_next,
    input logic [DEC_SYM_ADDR_W-1:0] back,

    input front_state_t  state,
    input front_status_t status,

    output front_state_t                       next_state,
    output front_status_t                      next_status,
    output logic                               make_job,
    output logic                               lost,
    output dec_job_t                           job,
    output logic          [DEC_SYM_ADDR_W-1:0] job_start
);

  logic sense_match;
  logic candidate_normal;
  logic candidate_inverted;
  logic aligned;
  logic check;
  logic miss_now;
  logic search;

  assign sense_match = status.inverted ? match_inverted : match_normal;
  assign candidate_normal = lead_ok && match_normal;
  assign candidate_inverted = lead_ok && !match_normal && !polarity && match_inverted;
  assign aligned = status.mode == MODE_ALIGNED ||
      (info_align == ALIGN_SECONDARY && status.mode == MODE_SEARCH && sec_match);
  assign check = status.mode == MODE_ALIGNED && at_check && !state.skip;
  assign miss_now = check && !sense_match;

  always_comb begin
    next_state = state;
    next_status = status;
    make_job = 1'b0;
    lost = 1'b0;
    search = 1'b0;
    job = '0;
    job.frame = status.frame;
    job.last_index = index;
    job.gen = gen;
    job.polarity = polarity;
    job_start = state.start;

    if (info_align != ALIGN_PATTERN) begin
      if (!aligned) begin
        // waiting for the secondary start
        next_state.start = write_next;
        next_state.pos   = '0;
      end else begin
        next_status.mode = MODE_ALIGNED;
        next_state.pos   = state.pos + DEC_FRAME_W'(1);
        if (info_continuous) begin
          if (state.pend_valid && at_tail) begin
            make_job = 1'b1;
            job_start = back;
            job.last_index = state.pend_index;
            job.gen = state.pend_gen;
            job.polarity = state.pend_polarity;
            next_state.pend_valid = 1'b0;
          end
          if (at_last) begin
            next_state.pend_valid = 1'b1;
            next_state.pend_index = index;
            next_state.pend_gen = gen;
            next_state.pend_polarity = polarity;
            next_state.start = write_next;
            next_state.pos = '0;
          end
        end else if (at_last) begin
          make_job = 1'b1;
          next_state.start = write_next;
          next_state.pos = '0;
        end
      end
    end else begin
      unique case (status.mode)
        MODE_CONFIRM: begin
          next_state.pos = state.pos + DEC_FRAME_W'(1);
          if (at_last) begin
            next_state.pend_index = index;
            next_state.pend_gen = gen;
            next_state.pend_polarity = polarity;
          end
          if (at_confirm) begin
            if (sense_match) begin
              make_job = 1'b1;
              job.inverted = status.inverted;
              job.last_index = state.pend_index;
              job.gen = state.pend_gen;
              job.polarity = state.pend_polarity;
              next_status.mode = MODE_ALIGNED;
              next_status.miss = '0;
              next_state.start = back;
              next_state.pos = DEC_FRAME_W'(info_pattern_len);
              next_state.skip = 1'b1;
              next_state.missed = 1'b0;
            end else begin
              search = 1'b1;
            end
          end
        end
        MODE_ALIGNED: begin
          next_state.pos = state.pos + DEC_FRAME_W'(1);
          if (check && sense_match) next_status.miss = '0;
          if (miss_now) begin
            next_status.miss = status.miss + DEC_MISS_W'(1);
            next_state.missed = 1'b1;
            lost = info_miss_limit != '0 && status.miss + DEC_MISS_W'(1) == info_miss_limit;
          end
          if (lost) begin
            search = 1'b1;
          end else if (at_last) begin
            make_job = 1'b1;
            job.inverted = status.inverted;
            job.pattern_missed = state.missed || miss_now;
            next_state.start = write_next;
            next_state.pos = '0;
            next_state.skip = 1'b0;
            next_state.missed = 1'b0;
          end
        end
        default: search = 1'b1;
      endcase

      // a search, also on the symbol that failed a confirmation or lost the alignment
      if (search) begin
        next_state.skip   = 1'b0;
        next_state.missed = 1'b0;
        next_status.miss  = '0;
        if (candidate_normal || candidate_inverted) begin
          next_status.mode = MODE_CONFIRM;
          next_status.inverted = candidate_inverted;
          next_state.start = back;
          next_state.pos = DEC_FRAME_W'(info_pattern_len);
          if (pattern_is_frame) begin
            next_state.pend_index = index;
            next_state.pend_gen = gen;
            next_state.pend_polarity = polarity;
          end
        end else begin
          next_status.mode = MODE_SEARCH;
          next_status.inverted = 1'b0;
        end
      end
    end

    if (make_job) next_status.frame = status.frame + DEC_FRAME_NUM_W'(1);
  end

endmodule
