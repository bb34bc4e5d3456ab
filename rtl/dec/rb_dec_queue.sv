module rb_dec_queue
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    parameter int unsigned JOBS = 128,
    parameter int unsigned FLUSH_PORTS = 3
) (
    input logic clk,
    input logic rst_n,

    input logic     enq_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the stream's settings are added at the head
    input dec_job_t enq_job,
    // verilator lint_on UNUSEDSIGNAL
    input logic     enq_stale,

    input logic [FLUSH_PORTS-1:0]                   flush_valid,
    input logic [FLUSH_PORTS-1:0][DEC_STREAM_W-1:0] flush_stream,

    input logic                      write_valid,
    input logic [  DEC_STREAM_W-1:0] write_stream,
    input logic [DEC_SYM_ADDR_W-1:0] write_addr,

    input logic hold,

    output logic     job_valid,
    input  logic     job_ready,
    output dec_job_t job,
    output logic     job_abort,
    input  logic     job_copied,

    output logic ev_full,
    output logic ev_overwrite,
    output logic ev_flushed
);

  localparam int unsigned SlotW = $clog2(JOBS);
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned DataW = 64;
  localparam int unsigned StreamSlots = 1 << DEC_STREAM_W;

  // one spare bit pads the slot to the macro width
  typedef struct packed {
    logic                       spare;
    logic [GEN_W-1:0]           gen;
    logic [DEC_FRAME_NUM_W-1:0] frame;
    logic [SCOUNT_W-1:0]        last_index;
    logic                       inverted;
    logic                       polarity;
    logic                       pattern_missed;
  } slot_data_t;

  // per slot, in flops for the overwrite and flush compares
  logic       [          JOBS-1:0] used_q;
  logic       [          JOBS-1:0] dead_q;
  logic       [          JOBS-1:0] stale_q;
  logic       [  DEC_STREAM_W-1:0] stream_q       [JOBS];
  logic       [DEC_SYM_ADDR_W-1:0] start_q        [JOBS];

  logic       [         SlotW-1:0] head_q;
  logic       [         SlotW-1:0] tail_q;
  logic       [        CountW-1:0] count_q;
  logic                            read_pending_q;
  logic                            loaded_q;
  // verilator lint_off UNUSEDSIGNAL
  slot_data_t                      offer_q;
  // verilator lint_on UNUSEDSIGNAL
  logic       [  DEC_STREAM_W-1:0] offer_stream_q;
  logic       [DEC_SYM_ADDR_W-1:0] offer_start_q;

  // set by a flush, cleared when a job of the stream ends its copy
  logic       [   StreamSlots-1:0] fresh_q;

  logic                            copy_valid_q;
  logic       [  DEC_STREAM_W-1:0] copy_stream_q;
  logic       [DEC_SYM_ADDR_W-1:0] copy_start_q;

  logic                            full;
  logic                            accept;
  logic       [          JOBS-1:0] flushed;
  logic       [          JOBS-1:0] hit;
  logic                            enq_flushed;
  logic                            copy_flushed;
  logic                            copy_hit;
  logic                            head_used;
  logic                            head_dead;
  logic                            head_stale;
  logic                            head_free;
  logic                            drop_dead;
  logic                            drop_stale;
  logic                            take;
  logic                            pop;
  logic                            read_en;
  logic                            ram_en;
  logic       [         SlotW-1:0] ram_addr;
  slot_data_t                      ram_wdata;
  logic       [         DataW-1:0] ram_rdata;

  function automatic logic stream_flushed(input logic [FLUSH_PORTS-1:0] valid,
                                          input logic [FLUSH_PORTS-1:0][DEC_STREAM_W-1:0] streams,
                                          input logic [DEC_STREAM_W-1:0] stream);
    logic found = 1'b0;
    for (int port = 0; port < FLUSH_PORTS; port++) begin
      found |= valid[port] && streams[port] == stream;
    end
    return found;
  endfunction

  // enqueue
  assign full = count_q == CountW'(JOBS);
  assign accept = enq_valid && !full;
  assign ev_full = enq_valid && full;
  assign enq_flushed = enq_stale || stream_flushed(flush_valid, flush_stream, enq_job.stream);

  // overwrite and flush compares
  always_comb begin
    for (int slot = 0; slot < JOBS; slot++) begin
      flushed[slot] = stream_flushed(flush_valid, flush_stream, stream_q[slot]);
      hit[slot] = write_valid && used_q[slot] && !dead_q[slot] && !stale_q[slot] &&
          stream_q[slot] == write_stream && start_q[slot] == write_addr;
    end
  end

  // an abort in the cycle that ends the copy wins, and the job path then withholds job_copied;
  // gating the abort with job_copied would close a loop through the job path
  assign copy_hit = write_valid && copy_valid_q &&
      copy_stream_q == write_stream && copy_start_q == write_addr;
  assign copy_flushed = copy_valid_q && !copy_hit && stream_flushed(
      flush_valid, flush_stream, copy_stream_q
  );
  assign job_abort = copy_hit || copy_flushed;
  assign ev_overwrite = (|hit) || copy_hit;

  // head
  assign head_used = count_q != '0;
  assign head_dead = dead_q[head_q];
  assign head_stale = stale_q[head_q];
  assign head_free = head_used && !read_pending_q;
  assign drop_dead = head_free && head_dead;
  assign drop_stale = head_free && !head_dead && head_stale && !hold;
  // no job is offered in the cycle of a symbol write, which may overwrite it
  assign job_valid = head_used && loaded_q && !head_dead && !head_stale && !hold &&
      !copy_valid_q && !write_valid;
  assign take = job_valid && job_ready;
  assign pop = take || drop_dead || drop_stale;
  assign ev_flushed = drop_stale || copy_flushed;

  // the write of an accepted job has the port, and the head is read in a later cycle
  assign read_en = head_used && !loaded_q && !read_pending_q && !head_dead && !head_stale &&
      !accept;

  always_comb begin
    job = '0;
    job.stream = offer_stream_q;
    job.start = offer_start_q;
    job.gen = offer_q.gen;
    job.frame = offer_q.frame;
    job.last_index = offer_q.last_index;
    job.inverted = offer_q.inverted;
    job.polarity = offer_q.polarity;
    job.pattern_missed = offer_q.pattern_missed;
    job.first = fresh_q[offer_stream_q];
  end

  // job fields beside the compared ones
  always_comb begin
    ram_wdata = '0;
    ram_wdata.gen = enq_job.gen;
    ram_wdata.frame = enq_job.frame;
    ram_wdata.last_index = enq_job.last_index;
    ram_wdata.inverted = enq_job.inverted;
    ram_wdata.polarity = enq_job.polarity;
    ram_wdata.pattern_missed = enq_job.pattern_missed;
  end

  assign ram_en   = accept || read_en;
  assign ram_addr = accept ? tail_q : head_q;

  rb_ram_sp #(
      .DEPTH(JOBS),
      .WIDTH(DataW)
  ) u_slots (
      .clk  (clk),
      .en   (ram_en),
      .we   (accept),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // slot flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q  <= '0;
      dead_q  <= '0;
      stale_q <= '0;
    end else begin
      dead_q  <= dead_q | hit;
      stale_q <= stale_q | flushed;
      if (pop) used_q[head_q] <= 1'b0;
      if (accept) begin
        used_q[tail_q]  <= 1'b1;
        dead_q[tail_q]  <= 1'b0;
        stale_q[tail_q] <= enq_flushed;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stream_q[tail_q] <= enq_job.stream;
      start_q[tail_q]  <= enq_job.start;
    end
  end

  // pointers and offer register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q         <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      read_pending_q <= 1'b0;
      loaded_q       <= 1'b0;
    end else begin
      if (accept) tail_q <= tail_q + SlotW'(1);
      if (pop) head_q <= head_q + SlotW'(1);
      count_q        <= count_q + CountW'(accept) - CountW'(pop);
      read_pending_q <= read_en;
      if (pop) loaded_q <= 1'b0;
      else if (read_pending_q) loaded_q <= 1'b1;
    end
  end

  // the slot's fields are copied with its RAM word, so the offer comes from registers
  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      offer_q        <= slot_data_t'(ram_rdata);
      offer_stream_q <= stream_q[head_q];
      offer_start_q  <= start_q[head_q];
    end
  end

  // first job copied since the stream's flush; a job dropped before its copy ends leaves the mark
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= '1;
    end else begin
      if (job_copied) fresh_q[copy_stream_q] <= 1'b0;
      for (int port = 0; port < FLUSH_PORTS; port++) begin
        if (flush_valid[port]) fresh_q[flush_stream[port]] <= 1'b1;
      end
    end
  end

  // job in copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_valid_q <= 1'b0;
    end else if (take) begin
      copy_valid_q <= 1'b1;
    end else if (job_copied || job_abort) begin
      copy_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      copy_stream_q <= offer_stream_q;
      copy_start_q  <= offer_start_q;
    end
  end

endmodule
