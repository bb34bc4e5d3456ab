module tb_axil_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic [19:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [19:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  // ways to skew AW against W, and the ready delay on B and R
  int unsigned max_skew = 2;
  int unsigned max_ready_delay = 2;
  int unsigned writes = 0;
  int unsigned reads = 0;

  initial begin
    awaddr  = '0;
    awprot  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arprot  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  // an access abandoned by a core reset returns this response
  localparam logic [2:0] Abandoned = 3'b100;

  typedef struct {
    logic [19:0] addr;
    logic [2:0]  prot;
  } address_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0]  strb;
  } data_t;

  // requests waiting for their channel, and whether each one was abandoned by a reset
  address_t aw_queue[$];
  data_t w_queue[$];
  address_t ar_queue[$];
  bit aw_lost[int unsigned];
  bit w_lost[int unsigned];
  bit ar_lost[int unsigned];
  int unsigned aw_asked = 0;
  int unsigned w_asked = 0;
  int unsigned ar_asked = 0;
  int unsigned aw_done = 0;
  int unsigned w_done = 0;
  int unsigned ar_done = 0;
  int unsigned failures = 0;

  // a handshake that the model counts must have shown its valid at the port
  function automatic void check_shown(input string channel, input logic valid);
    if (rst_n && valid !== 1'b1) begin
      failures++;
      $error("host model: %s request counted as taken with its valid low", channel);
    end
  endfunction

  // One process drives each request channel and lowers its valid before it presents the next
  // request, because one simulator commits two nonblocking writes of one step in source order,
  // not in the order run. A request that follows another in the same step is kept this way.
  initial begin
    forever begin
      awvalid <= 1'b0;
      wait (aw_queue.size() != 0);
      awaddr  <= aw_queue[0].addr;
      awprot  <= aw_queue[0].prot;
      awvalid <= 1'b1;
      do @(posedge clk); while (!(awready && rst_n) && rst_n);
      check_shown("AW", awvalid);
      aw_lost[aw_done] = !rst_n;
      void'(aw_queue.pop_front());
      aw_done++;
    end
  end

  initial begin
    forever begin
      wvalid <= 1'b0;
      wait (w_queue.size() != 0);
      wdata  <= w_queue[0].data;
      wstrb  <= w_queue[0].strb;
      wvalid <= 1'b1;
      do @(posedge clk); while (!(wready && rst_n) && rst_n);
      check_shown("W", wvalid);
      w_lost[w_done] = !rst_n;
      void'(w_queue.pop_front());
      w_done++;
    end
  end

  initial begin
    forever begin
      arvalid <= 1'b0;
      wait (ar_queue.size() != 0);
      araddr  <= ar_queue[0].addr;
      arprot  <= ar_queue[0].prot;
      arvalid <= 1'b1;
      do @(posedge clk); while (!(arready && rst_n) && rst_n);
      check_shown("AR", arvalid);
      ar_lost[ar_done] = !rst_n;
      void'(ar_queue.pop_front());
      ar_done++;
    end
  end

  // each returns at the edge that takes the request, or at the first edge in reset
  task automatic send_aw(input logic [19:0] addr, output bit lost);
    int unsigned ticket;
    ticket = aw_asked++;
    aw_queue.push_back('{addr, 3'($urandom)});
    wait (aw_done > ticket);
    lost = aw_lost[ticket];
    aw_lost.delete(ticket);
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, output bit lost);
    int unsigned ticket;
    ticket = w_asked++;
    w_queue.push_back('{data, strb});
    wait (w_done > ticket);
    lost = w_lost[ticket];
    w_lost.delete(ticket);
  endtask

  task automatic send_ar(input logic [19:0] addr, output bit lost);
    int unsigned ticket;
    ticket = ar_asked++;
    ar_queue.push_back('{addr, 3'($urandom)});
    wait (ar_done > ticket);
    lost = ar_lost[ticket];
    ar_lost.delete(ticket);
  endtask

  // presents AW and W from the next edge on, in either order
  task automatic write(input logic [19:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [2:0] resp);
    int unsigned aw_delay;
    int unsigned w_delay;
    bit aw_lost;
    bit w_lost;
    aw_delay = $urandom_range(max_skew);
    w_delay  = $urandom_range(max_skew);
    if ($urandom_range(1) != 0) aw_delay = 0;
    else w_delay = 0;
    aw_lost = 1'b0;
    w_lost  = 1'b0;
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        send_aw(addr, aw_lost);
      end
      begin
        repeat (w_delay) @(posedge clk);
        send_w(data, strb, w_lost);
      end
    join
    if (aw_lost || w_lost) begin
      resp = Abandoned;
      return;
    end
    repeat ($urandom_range(max_ready_delay)) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid && rst_n);
    bready <= 1'b0;
    resp = rst_n ? {1'b0, bresp} : Abandoned;
    writes++;
  endtask

  // accesses whose response is left waiting with ready low
  task automatic read_held(input logic [19:0] addr, output bit taken);
    bit lost;
    send_ar(addr, lost);
    taken = !lost;
  endtask

  task automatic write_held(input logic [19:0] addr, input logic [31:0] data, output bit taken);
    bit aw_lost;
    bit w_lost;
    fork
      send_aw(addr, aw_lost);
      send_w(data, 4'hf, w_lost);
    join
    taken = !(aw_lost || w_lost);
  endtask

  task automatic read(input logic [19:0] addr, output logic [31:0] data, output logic [2:0] resp);
    bit lost;
    send_ar(addr, lost);
    data = '0;
    if (lost) begin
      resp = Abandoned;
      return;
    end
    repeat ($urandom_range(max_ready_delay)) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid && rst_n);
    rready <= 1'b0;
    data = rdata;
    resp = rst_n ? {1'b0, rresp} : Abandoned;
    reads++;
  endtask

endmodule
