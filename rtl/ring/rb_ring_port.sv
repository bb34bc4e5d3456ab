module rb_ring_port
  import rb_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       req_valid,
    output logic                       req_ready,
    input  stream_t                    req_stream,
    input  logic    [      WPOS_W-1:0] req_wpos,
    output logic                       head_valid,
    output logic    [RING_MACRO_W-1:0] head_macro,
    output logic    [ RING_ADDR_W-2:0] head_addr,
    output stream_t                    head_stream,
    output logic    [      WPOS_W-1:0] head_wpos,
    input  logic                       head_pop
);

  localparam int unsigned Entries = 2;
  localparam int unsigned CountW = 2;

  typedef struct packed {
    stream_t                 stream;
    logic [WPOS_W-1:0]       wpos;
    logic [RING_MACRO_W-1:0] macro;
    logic [RING_ADDR_W-2:0]  addr;
  } entry_t;

  entry_t entry_q[Entries];
  entry_t incoming;
  logic [RING_ADDR_W-1:0] ring_word;
  logic [CountW-1:0] count_q;
  logic push;

  // requested ring word
  always_comb begin
    unique case (req_stream)
      STREAM_E5L: ring_word = {1'b0, req_wpos[RING_ADDR_W-2:0]};
      STREAM_E5U: ring_word = {1'b1, req_wpos[RING_ADDR_W-2:0]};
      default:    ring_word = req_wpos[RING_ADDR_W-1:0];
    endcase
  end

  assign incoming.stream = req_stream;
  assign incoming.wpos = req_wpos;
  assign incoming.macro = {req_stream != STREAM_L1, ring_word[0]};
  assign incoming.addr = ring_word[RING_ADDR_W-1:1];

  assign req_ready = rst_n && count_q != CountW'(Entries);
  assign push = req_valid && req_ready;

  // queue occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push && !head_pop) begin
      count_q <= count_q + CountW'(1);
    end else if (head_pop && !push) begin
      count_q <= count_q - CountW'(1);
    end
  end

  // entries, head in entry 0
  always_ff @(posedge clk) begin
    if (head_pop) begin
      entry_q[0] <= (push && count_q == CountW'(1)) ? incoming : entry_q[1];
      if (push && count_q == CountW'(2)) entry_q[1] <= incoming;
    end else if (push) begin
      if (count_q == '0) entry_q[0] <= incoming;
      else entry_q[1] <= incoming;
    end
  end

  assign head_valid  = count_q != '0;
  assign head_macro  = entry_q[0].macro;
  assign head_addr   = entry_q[0].addr;
  assign head_stream = entry_q[0].stream;
  assign head_wpos   = entry_q[0].wpos;

endmodule
