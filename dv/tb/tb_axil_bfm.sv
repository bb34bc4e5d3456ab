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

  task automatic send_aw(input logic [19:0] addr, output bit lost);
    lost = 1'b0;
    awaddr  <= addr;
    awprot  <= 3'($urandom);
    awvalid <= 1'b1;
    do @(posedge clk); while (!(awready && rst_n) && rst_n);
    if (!rst_n) lost = 1'b1;
    awvalid <= 1'b0;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, output bit lost);
    lost = 1'b0;
    wdata  <= data;
    wstrb  <= strb;
    wvalid <= 1'b1;
    do @(posedge clk); while (!(wready && rst_n) && rst_n);
    if (!rst_n) lost = 1'b1;
    wvalid <= 1'b0;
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
    araddr  <= addr;
    arprot  <= 3'($urandom);
    arvalid <= 1'b1;
    do @(posedge clk); while (!(arready && rst_n) && rst_n);
    arvalid <= 1'b0;
    taken = rst_n;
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
    araddr  <= addr;
    arprot  <= 3'($urandom);
    arvalid <= 1'b1;
    do @(posedge clk); while (!(arready && rst_n) && rst_n);
    arvalid <= 1'b0;
    data = '0;
    if (!rst_n) begin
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
