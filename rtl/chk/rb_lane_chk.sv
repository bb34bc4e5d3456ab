module rb_lane_chk
  import rb_pkg::*;
  import rb_lane_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned RING_CREDITS = 4
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      job_valid,
    input logic                                      job_ready,
    input job_t                                      job_payload,
    input logic                                      wb_valid,
    input logic                                      wb_ready,
    input writeback_t                                wb_payload,
    input logic                                      dump_valid,
    input logic                                      dump_ready,
    input dump_t                                     dump_payload,
    input logic                                      ring_req_valid,
    input logic                                      ring_req_ready,
    input stream_t                                   ring_req_stream,
    input logic         [                WPOS_W-1:0] ring_req_wpos,
    input logic                                      ring_resp_valid,
    input logic                                      chip_req_valid,
    input logic                                      chip_req_ready,
    input logic         [            CHIP_IDX_W-1:0] chip_req_start,
    input logic         [            CHIP_IDX_W-1:0] chip_req_capture,
    input logic         [                  CH_W-1:0] chip_req_ch,
    input logic                                      chip_beat_valid,
    input logic                                      chip_beat_last,
    input logic         [               N_SLOTS-1:0] slot_held,
    input logic         [                  CH_W-1:0] slot_ch_0,
    input logic         [                  CH_W-1:0] slot_ch_1,
    input logic         [               N_BANKS-1:0] bank_held,
    input logic         [               N_BANKS-1:0] bank_ready,
    input logic                                      chip_load,
    input logic                                      chip_bank,
    input logic                                      dp_issue,
    input logic                                      dp_bank,
    input logic                                      dp_stall,
    input logic                                      read_valid,
    input logic                                      read_bank,
    input group_rel_t                                read_rel,
    input logic                                      dp_pop,
    input logic         [           GROUP_IDX_W-1:0] dp_group,
    input logic         [$clog2(RING_CREDITS+1)-1:0] fifo_count,
    input logic         [$clog2(RING_CREDITS+1)-1:0] ring_reserved,
    input logic                                      out_valid,
    input logic                                      out_ready,
    input logic                                      result_full,
    input logic                                      finish,
    input pass_result_t                              result_0,
    input pass_result_t                              result_1,
    input logic                                      finish_boundary,
    input lobe_sums_t                                finish_sums_in,
    input lobe_sums_t                                finish_wb_sums,
    input lobe_sums_t                                finish_dump_sums
);

  // job port
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid);

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> $stable(
      job_payload
  ));

  a_job_ready_kept :
  assert property (@(posedge clk) disable iff (!rst_n) job_ready && !job_valid |=> job_ready);

  a_job_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_ready);

  // writeback and dump ports
  a_wb_held :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && !wb_ready |=> wb_valid);

  a_wb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && !wb_ready |=> $stable(
      wb_payload
  ));

  a_dump_held :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid && !dump_ready |=> dump_valid);

  a_dump_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid && !dump_ready |=> $stable(
      dump_payload
  ));

  a_outputs_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !wb_valid && !dump_valid);

  a_dump_matches_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid |-> dump_payload.ch == wb_payload.ch && dump_payload.gen == wb_payload.gen);

  a_dump_has_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid |-> wb_payload.boundary);

  // ring port
  a_ring_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_req_valid && !ring_req_ready |=> ring_req_valid);

  a_ring_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_req_valid && !ring_req_ready |=> $stable(
      ring_req_stream
  ) && $stable(
      ring_req_wpos
  ));

  a_ring_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !ring_req_valid);

  a_ring_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ring_reserved) <= RING_CREDITS);

  a_ring_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_resp_valid |-> int'(fifo_count) < RING_CREDITS || dp_pop);

  a_ring_buffer_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) dp_issue |-> fifo_count != '0);

  a_ring_buffer_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= ring_reserved);

  // chip port
  a_chip_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      chip_req_valid && !chip_req_ready |=> chip_req_valid);

  a_chip_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      chip_req_valid && !chip_req_ready |=>
      $stable(
      chip_req_start
  ) && $stable(
      chip_req_capture
  ) && $stable(
      chip_req_ch
  ));

  a_chip_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !chip_req_valid);

  // beats come only for a taken window, and never for more windows than buffers
  localparam int unsigned WindowsW = $clog2(N_BANKS + 1);

  logic [WindowsW-1:0] windows_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows_open <= '0;
    end else begin
      windows_open <= windows_open + WindowsW'(chip_req_valid && chip_req_ready) -
                      WindowsW'(chip_beat_valid && chip_beat_last);
    end
  end

  a_chip_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) chip_beat_valid |-> windows_open != '0);

  a_chip_windows_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) windows_open <= WindowsW'(N_BANKS));

  // chip buffers
  a_bank_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) chip_load |-> !bank_held[chip_bank]);

  a_bank_issue_held :
  assert property (@(posedge clk) disable iff (!rst_n) dp_issue |-> bank_held[dp_bank]);

  // beats in each bank since its window was requested; windows arrive in request order
  localparam int unsigned BeatsW = $clog2(WINDOW_BEATS + 1);

  logic [BeatsW-1:0] bank_beats     [N_BANKS];
  logic              fill_bank;
  logic              read_in_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_bank <= 1'b0;
      for (int b = 0; b < N_BANKS; b++) begin
        bank_beats[b] <= '0;
      end
    end else begin
      if (chip_beat_valid && chip_beat_last) begin
        fill_bank <= !fill_bank;
      end
      for (int b = 0; b < N_BANKS; b++) begin
        if (chip_load && chip_bank == 1'(b)) begin
          bank_beats[b] <= '0;
        end else if (chip_beat_valid && fill_bank == 1'(b)) begin
          bank_beats[b] <= bank_beats[b] + 1'b1;
        end
      end
    end
  end

  // every chip that a group in the datapath reads has arrived
  always_comb begin
    read_in_window = 1'b1;
    for (int s = 0; s < SAMPLES_PER_CYCLE; s++) begin
      for (int t = 0; t < N_PILOT_TAPS; t++) begin
        if (32'(read_rel[s][t]) >= 32'(bank_beats[read_bank]) * CHIP_BEAT) begin
          read_in_window = 1'b0;
        end
      end
    end
  end

  a_chips_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && !dp_stall |-> read_in_window);

  a_bank_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_ready & ~bank_held) == '0);

  // every sample once: a pass is 256 consecutive groups and one pop each eight
  a_pop_on_word_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_pop |-> dp_issue && dp_group[WORD_GROUP_W-1:0] == WORD_GROUP_W'(GROUPS_PER_WORD - 1));

  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n) dp_issue |=> dp_group == $past(
      dp_group
  ) + GROUP_IDX_W'(1));

  a_group_held :
  assert property (@(posedge clk) disable iff (!rst_n) !dp_issue |=> $stable(dp_group));

  // results
  a_result_accept :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready |-> !result_full);

  a_finish_outputs_free :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> !wb_valid && !dump_valid);

  // ownership: the lane never holds two jobs of one channel
  a_exclusive_channel :
  assert property (@(posedge clk) disable iff (!rst_n) slot_held == '1 |-> slot_ch_0 != slot_ch_1)
  else $error("lane %0d holds two jobs of channel %0d", LANE, slot_ch_0);

  // the writeback carries the channel, generation and chunk of the oldest job held
  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic [GEN_W-1:0]   gen;
    logic [CHUNK_W-1:0] chunk;
  } job_tag_t;

  localparam int unsigned TagSlots = 4;
  localparam int unsigned TagW = $clog2(TagSlots);
  localparam int unsigned TagCountW = TagW + 1;

  job_tag_t tags[TagSlots];
  logic [TagW-1:0] tag_wr;
  logic [TagW-1:0] tag_rd;
  logic [TagCountW-1:0] tag_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_wr <= '0;
      tag_rd <= '0;
      tag_count <= '0;
    end else begin
      if (job_valid && job_ready) begin
        tags[tag_wr] <= '{job_payload.ch, job_payload.gen, job_payload.chunk};
        tag_wr <= tag_wr + 1'b1;
      end
      if (wb_valid && wb_ready) begin
        tag_rd <= tag_rd + 1'b1;
      end
      tag_count <= tag_count + TagCountW'(job_valid && job_ready) -
          TagCountW'(wb_valid && wb_ready);
    end
  end

  a_writeback_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_ready |-> tag_count != '0);

  a_writeback_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid && wb_ready |->
      wb_payload.ch == tags[tag_rd].ch && wb_payload.gen == tags[tag_rd].gen &&
      wb_payload.chunk == tags[tag_rd].chunk)
  else
    $error(
        "lane %0d wrote back channel %0d generation %0d, oldest job is channel %0d generation %0d",
        LANE,
        wb_payload.ch,
        wb_payload.gen,
        tags[tag_rd].ch,
        tags[tag_rd].gen
    );

  a_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) tag_count <= TagCountW'(3));

  // a job of a channel whose writeback is still owed
  logic accept_conflict;

  always_comb begin
    accept_conflict = 1'b0;
    for (int k = 0; k < 3; k++) begin
      if (TagCountW'(k) < tag_count && !(k == 0 && wb_valid && wb_ready) &&
          tags[TagW'(tag_rd + TagW'(k))].ch == job_payload.ch) begin
        accept_conflict = 1'b1;
      end
    end
  end

  a_accept_other_channel :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> !accept_conflict)
  else $error("lane %0d took a second job of channel %0d", LANE, job_payload.ch);

  // integration split at finish: the closed integration takes its running sums plus the
  // samples before the boundary, the opened one the rest, and a chunk without a boundary
  // keeps every sample in its running sums
  localparam logic signed [SUM_W:0] SumMax = (SUM_W + 1)'({(SUM_W - 1) {1'b1}});
  localparam logic signed [SUM_W:0] SumMin = -SumMax - 1;

  function automatic logic [SUM_W-1:0] add_clamped(input logic [SUM_W-1:0] sum,
                                                   input logic [CHUNK_SUM_W-1:0] part);
    logic signed [SUM_W:0] total;
    total = $signed({sum[SUM_W-1], sum}) + (SUM_W + 1)'($signed(part));
    if (total > SumMax) return {1'b0, {(SUM_W - 1) {1'b1}}};
    if (total < SumMin) return {1'b1, {(SUM_W - 1) {1'b0}}};
    return total[SUM_W-1:0];
  endfunction

  pass_result_t lobe_result[N_LOBES];
  logic [N_LOBES-1:0][N_TAPS-1:0][N_PARTS-1:0] closed_ok;
  logic [N_LOBES-1:0][N_TAPS-1:0][N_PARTS-1:0] opened_ok;

  assign lobe_result[0] = result_0;
  assign lobe_result[1] = result_1;

  always_comb begin
    for (int lobe = 0; lobe < N_LOBES; lobe++) begin
      for (int tap = 0; tap < N_TAPS; tap++) begin
        for (int part = 0; part < N_PARTS; part++) begin
          logic [SUM_W-1:0] running;
          logic [SUM_W-1:0] closed;
          logic [SUM_W-1:0] kept;
          logic [SUM_W-1:0] post;
          running = part == 0 ? finish_sums_in[lobe][tap].i : finish_sums_in[lobe][tap].q;
          closed = part == 0 ? finish_dump_sums[lobe][tap].i : finish_dump_sums[lobe][tap].q;
          kept = part == 0 ? finish_wb_sums[lobe][tap].i : finish_wb_sums[lobe][tap].q;
          post = SUM_W'($signed(lobe_result[lobe].post[tap][part]));
          if (finish_boundary) begin
            closed_ok[lobe][tap][part] = closed ==
                add_clamped(running, lobe_result[lobe].pre[tap][part]);
            opened_ok[lobe][tap][part] = kept == post;
          end else begin
            closed_ok[lobe][tap][part] = kept ==
                add_clamped(running, lobe_result[lobe].pre[tap][part]);
            opened_ok[lobe][tap][part] = post == '0;
          end
        end
      end
    end
  end

  a_split_closed :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> &closed_ok)
  else $error("lane %0d closed an integration without exactly its samples", LANE);

  a_split_opened :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> &opened_ok)
  else $error("lane %0d opened an integration without exactly the samples past the boundary", LANE);

  // corner cases reached
  c_two_jobs_held :
  cover property (@(posedge clk) disable iff (!rst_n) slot_held == '1);

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule
