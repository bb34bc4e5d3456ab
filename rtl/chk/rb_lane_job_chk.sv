module rb_lane_job_chk
  import rb_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input logic job_ready,
    input logic job_split,
    input logic ring_resp_valid,
    input logic wb_valid,
    input logic wb_ready
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned WordsW = 7;
  localparam int unsigned AgeW = 16;

  // A job's span starts at its acceptance, or at the end of the job ahead of it in the lane
  // when that comes later, and ends with the response to its last ring word. The lane
  // requests ring words in job order, so the spans of one lane never overlap. A queued job
  // is one taken while the job ahead still had ring words to come.
  logic [WordsW-1:0] words_left [Depth];
  logic              queued     [Depth];
  logic [  PtrW-1:0] read_ptr;
  logic [  PtrW-1:0] write_ptr;
  logic [CountW-1:0] reading;
  logic [  AgeW-1:0] age;
  logic              accept;
  logic              head_done;
  logic              head_start;

  assign accept = job_valid && job_ready;
  assign head_done = ring_resp_valid && reading != '0 && words_left[read_ptr] == WordsW'(1);
  assign head_start = head_done ? reading > CountW'(1) || accept : accept && reading == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      reading   <= '0;
      age       <= '0;
    end else begin
      if (accept) begin
        words_left[write_ptr] <= job_split ? WordsW'(2 * CHUNK_WORDS) : WordsW'(CHUNK_WORDS);
        queued[write_ptr] <= reading != '0;
        write_ptr <= write_ptr + 1'b1;
      end
      if (ring_resp_valid && reading != '0) begin
        words_left[read_ptr] <= words_left[read_ptr] - 1'b1;
      end
      if (head_done) begin
        read_ptr <= read_ptr + 1'b1;
      end
      reading <= reading + CountW'(accept) - CountW'(head_done);

      // age of the job at the head, counted from the cycle its span starts
      if (head_start) begin
        age <= AgeW'(1);
      end else if (reading != '0 && age != '1) begin
        age <= age + 1'b1;
      end
    end
  end

  // every job, queued or taken by an idle lane with its set-up and first chip window
  a_job_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading != '0 |-> 32'(age) <= WORST_JOB_CYCLES)
  else
    $error(
        "lane %0d: job %0d cycles into its span without its last ring word, bound %0d",
        LANE,
        $sampled(
            age
        ),
        WORST_JOB_CYCLES
    );

  a_ring_word_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) ring_resp_valid |-> reading != '0);

  a_jobs_reading_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reading <= CountW'(2));

  // figures for the test log, kept across resets
  longint unsigned cycle;
  longint unsigned accepted[Depth];
  logic [PtrW-1:0] accept_ptr;
  logic [PtrW-1:0] wb_ptr;
  logic wb_offered;
  int unsigned jobs;
  int unsigned longest_queued;
  int unsigned longest_idle;
  longint unsigned longest_writeback;

  initial begin
    cycle = 0;
    jobs = 0;
    longest_queued = 0;
    longest_idle = 0;
    longest_writeback = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      accept_ptr <= '0;
      wb_ptr <= '0;
      wb_offered <= 1'b0;
    end else begin
      wb_offered <= wb_valid && !wb_ready;
      if (accept) begin
        accepted[accept_ptr] <= cycle;
        accept_ptr <= accept_ptr + 1'b1;
        jobs <= jobs + 1;
      end
      if (head_done && queued[read_ptr] && 32'(age) > longest_queued) longest_queued <= 32'(age);
      if (head_done && !queued[read_ptr] && 32'(age) > longest_idle) longest_idle <= 32'(age);
      if (wb_valid && !wb_offered && cycle - accepted[wb_ptr] > longest_writeback)
        longest_writeback <= cycle - accepted[wb_ptr];
      if (wb_valid && wb_ready) wb_ptr <= wb_ptr + 1'b1;
    end
  end

  final
    $display(
        "lane %0d: %0d jobs, longest span %0d cycles queued and %0d taken idle (bound %0d), longest acceptance to writeback %0d",
        LANE,
        jobs,
        longest_queued,
        longest_idle,
        WORST_JOB_CYCLES,
        longest_writeback
    );

endmodule
