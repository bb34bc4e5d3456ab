module rb_ring_chk
  import rb_pkg::*;
#(
    parameter int unsigned LANES  = 8,
    parameter int unsigned MACROS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic    [LANES:0]             req_valid,
    input logic    [LANES:0]             req_ready,
    input stream_t [LANES:0]             req_stream,
    input logic    [LANES:0][WPOS_W-1:0] req_wpos,
    input logic    [LANES:0]             head_valid,
    input logic    [LANES:0]             head_pop,
    input logic    [LANES:0]             resp_valid,

    input logic    l1_valid,
    input stream_t l1_stream,
    input logic    e5_valid,
    input stream_t e5_stream,

    input logic    [   MACROS-1:0]             write_busy,
    input logic    [   MACROS-1:0][   LANES:0] grant,
    input logic    [      LANES:0]             access_port  [MACROS],
    input stream_t                             access_stream[MACROS],
    input logic    [   WPOS_W-1:0]             access_wpos  [MACROS],
    input logic    [N_STREAMS-1:0][WPOS_W-1:0] words,
    input logic    [N_STREAMS-1:0][WPOS_W-1:0] low
);

  localparam int unsigned Ports = LANES + 1;
  localparam int unsigned QueueEntries = 2;
  localparam int unsigned PipelineDepth = 2;
  localparam int unsigned LaneWaitLimit = 2 * LANES + 4;

  function automatic logic [WPOS_W-1:0] depth_of(int unsigned stream);
    return (stream == int'(STREAM_E5L) || stream == int'(STREAM_E5U)) ? WPOS_W'(RING_WORDS / 2) :
        WPOS_W'(RING_WORDS);
  endfunction

  int unsigned queued[Ports];
  int unsigned outstanding[Ports];
  int unsigned lane_wait[Ports];

  // request, queue and response accounting
  always_ff @(posedge clk) begin
    for (int port = 0; port < int'(Ports); port++) begin
      if (!rst_n) begin
        queued[port] <= 0;
        outstanding[port] <= 0;
        lane_wait[port] <= 0;
      end else begin
        queued[port] <= queued[port] + int'(req_valid[port] && req_ready[port]) -
            int'(head_pop[port]);
        outstanding[port] <= outstanding[port] + int'(req_valid[port] && req_ready[port]) -
            int'(resp_valid[port]);
        lane_wait[port] <= (head_valid[port] && !head_pop[port]) ? lane_wait[port] + 1 : 0;
      end
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic [MACROS-1:0] port_grant;

    for (genvar macro = 0; macro < MACROS; macro++) begin : g_grant
      assign port_grant[macro] = grant[macro][port];
    end

    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && !req_ready[port] |=>
        req_valid[port] && $stable(
        req_stream[port]
    ) && $stable(
        req_wpos[port]
    ))
    else $error("ring port %0d: request dropped or changed while stalled", port);

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queued[port] <= QueueEntries)
    else $error("ring port %0d: request queue overflow", port);

    a_head_matches_queue :
    assert property (@(posedge clk) disable iff (!rst_n) head_valid[port] == (queued[port] != 0))
    else $error("ring port %0d: head valid disagrees with the queue count", port);

    a_pop_needs_head :
    assert property (@(posedge clk) disable iff (!rst_n) head_pop[port] |-> head_valid[port])
    else $error("ring port %0d: pop of an empty queue", port);

    a_resp_requested :
    assert property (@(posedge clk) disable iff (!rst_n) resp_valid[port] |-> outstanding[port] > 0)
    else $error("ring port %0d: response without a request", port);

    a_outstanding_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding[port] <= QueueEntries + PipelineDepth)
    else $error("ring port %0d: too many requests in flight", port);

    a_one_macro :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_grant))
    else $error("ring port %0d: granted by two macros", port);

    if (port < LANES) begin : g_lane
      a_lane_progress :
      assert property (@(posedge clk) disable iff (!rst_n) lane_wait[port] < LaneWaitLimit)
      else $error("ring lane port %0d: head waited %0d cycles", port, lane_wait[port]);
    end
  end

  // macro accesses
  for (genvar macro = 0; macro < MACROS; macro++) begin : g_macro
    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[macro]))
    else $error("ring macro %0d: two grants in one cycle", macro);

    a_write_excludes_read :
    assert property (@(posedge clk) disable iff (!rst_n) write_busy[macro] |-> grant[macro] == '0)
    else $error("ring macro %0d: read granted during a write", macro);

    // a position not yet written is a requester error once the stream holds a chunk
    a_position_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        access_port[macro] != '0 &&
        words[access_stream[macro]] >= WPOS_W'(CHUNK_WORDS) |->
        access_wpos[macro] < words[access_stream[macro]])
    else
      $error(
          "ring macro %0d: read of stream %0d word %0d, only %0d written",
          macro,
          access_stream[macro],
          access_wpos[macro],
          words[access_stream[macro]]
      );
  end

  // stream counts
  for (genvar stream = 0; stream < N_STREAMS; stream++) begin : g_stream
    a_low_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        low[stream] <= words[stream] && words[stream] - low[stream] <= depth_of(
        stream
    ))
    else
      $error(
          "ring stream %0d: window %0d..%0d is not within the ring",
          stream,
          low[stream],
          words[stream]
      );

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) words[stream] == $past(
        words[stream]
    ) || words[stream] == $past(
        words[stream]
    ) + WPOS_W'(1) || words[stream] == '0)
    else $error("ring stream %0d: written count jumped", stream);
  end

  // groups
  a_l1_stream :
  assert property (@(posedge clk) disable iff (!rst_n) l1_valid |-> l1_stream == STREAM_L1)
  else $error("ring: non-L1 group on the L1 input");

  a_e5_stream :
  assert property (@(posedge clk) disable iff (!rst_n) e5_valid |-> e5_stream != STREAM_L1)
  else $error("ring: L1 group on the E5 input");

endmodule
