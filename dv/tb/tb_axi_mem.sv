// verilator lint_off BLKSEQ
// the memory keeps its bursts in queues, which the clocked process updates in place
module tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready
);

  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int unsigned beats;
    int unsigned index;
  } burst_t;

  typedef struct {
    logic [3:0]   id;
    logic [1:0]   resp;
    logic [39:0]  addr;
    logic [127:0] data[$];
    int unsigned  due;
  } response_t;

  // host memory in 16-byte beats, keyed by address bits 39:4
  logic [127:0] mem[logic [35:0]];

  // stall percentages per channel and the longest B delay
  int unsigned aw_stall = 0;
  int unsigned w_stall = 0;
  int unsigned b_stall = 0;
  int unsigned max_b_delay = 0;

  // responses other than OKAY, by burst number since the start of the test
  logic [1:0] inject[int unsigned];

  // address and length of every burst taken, by burst number
  logic [39:0] burst_address[int unsigned];
  int unsigned burst_beats[int unsigned];

  int unsigned bursts;
  int unsigned beats_taken;
  int unsigned responses;
  int unsigned failures = 0;
  int unsigned cycle;

  burst_t address_queue[$];
  logic [127:0] data_queue[$];
  bit last_queue[$];
  response_t response_queue[$];
  response_t current;
  bit current_open;
  int unsigned current_beats;
  burst_t current_burst;

  // stability of a stalled request
  logic aw_held;
  logic w_held;
  logic [3:0] aw_id_held;
  logic [39:0] aw_addr_held;
  logic [7:0] aw_len_held;
  logic [127:0] w_data_held;
  logic w_last_held;

  function automatic void fail(input string message);
    failures++;
    $error("axi memory: %s", message);
  endfunction

  function automatic logic [127:0] peek(input logic [39:4] addr);
    if (mem.exists(addr)) return mem[addr];
    return 'x;
  endfunction

  initial begin
    aw_held = 1'b0;
    w_held = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      address_queue.delete();
      data_queue.delete();
      last_queue.delete();
      response_queue.delete();
      current_open = 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      // address channel
      if (awvalid && awready) begin
        burst_t burst;
        if (awburst != 2'b01) fail($sformatf("burst %0d is not INCR (%0d)", bursts, awburst));
        if (awlen > 8'd15) fail($sformatf("burst %0d has %0d beats", bursts, awlen + 1));
        if (awsize != 3'd4) fail($sformatf("burst %0d has AWSIZE %0d", bursts, awsize));
        if (awaddr[3:0] != 4'd0) fail($sformatf("burst %0d address %h unaligned", bursts, awaddr));
        if ({1'b0, awaddr[11:0]} + 13'((32'(awlen) + 1) * 16) > 13'h1000)
          fail($sformatf("burst %0d at %h crosses 4 KB", bursts, awaddr));
        if (awcache != 4'b0011) fail($sformatf("burst %0d has AWCACHE %b", bursts, awcache));
        if (awprot != 3'b000) fail($sformatf("burst %0d has AWPROT %b", bursts, awprot));
        if (awid > 4'd4) fail($sformatf("burst %0d has AWID %0d", bursts, awid));
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = 32'(awlen) + 1;
        burst.index = bursts;
        address_queue.push_back(burst);
        burst_address[bursts] = awaddr;
        burst_beats[bursts]   = burst.beats;
        bursts <= bursts + 1;
      end
      if (aw_held && !(awvalid && aw_id_held == awid && aw_addr_held == awaddr &&
                       aw_len_held == awlen))
        fail("AW changed or dropped before AWREADY");
      aw_held <= awvalid && !awready;
      aw_id_held <= awid;
      aw_addr_held <= awaddr;
      aw_len_held <= awlen;
      awready <= ($urandom_range(99) >= aw_stall);

      // data channel
      if (wvalid && wready) begin
        if (wstrb != '1) fail($sformatf("WSTRB %h is not all ones", wstrb));
        data_queue.push_back(wdata);
        last_queue.push_back(wlast);
        beats_taken <= beats_taken + 1;
      end
      if (w_held && !(wvalid && w_data_held == wdata && w_last_held == wlast))
        fail("W changed or dropped before WREADY");
      w_held <= wvalid && !wready;
      w_data_held <= wdata;
      w_last_held <= wlast;
      wready <= ($urandom_range(99) >= w_stall);

      // beats meet their burst in AW order
      while (data_queue.size() != 0 && (current_open || address_queue.size() != 0)) begin
        logic [127:0] beat;
        bit last;
        if (!current_open) begin
          current_burst = address_queue.pop_front();
          current.id = current_burst.id;
          current.addr = current_burst.addr;
          current.data.delete();
          current.resp  = inject.exists(current_burst.index) ? inject[current_burst.index] : 2'b00;
          current_open  = 1'b1;
          current_beats = 0;
        end
        beat = data_queue.pop_front();
        last = last_queue.pop_front();
        current.data.push_back(beat);
        current_beats++;
        if (last != (current_beats == current_burst.beats))
          fail($sformatf(
               "WLAST %0d on beat %0d of a %0d-beat burst", last, current_beats, current_burst.beats
               ));
        if (current_beats == current_burst.beats) begin
          current.due = cycle + $urandom_range(max_b_delay);
          response_queue.push_back(current);
          current_open = 1'b0;
        end
      end

      // responses in burst order; the memory is written only on OKAY
      if (bvalid && !bready) fail("BREADY low while BVALID");
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && response_queue.size() != 0 &&
          response_queue[0].due <= cycle && $urandom_range(
              99
          ) >= b_stall) begin
        response_t done;
        done = response_queue.pop_front();
        if (done.resp == 2'b00)
          foreach (done.data[beat]) mem[done.addr[39:4]+36'(beat)] = done.data[beat];
        bvalid <= 1'b1;
        bid <= done.id;
        bresp <= done.resp;
        responses <= responses + 1;
      end
    end
  end

endmodule
// verilator lint_on BLKSEQ
