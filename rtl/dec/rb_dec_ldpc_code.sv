module rb_dec_ldpc_code
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    localparam int unsigned EntryWidth = 18,
    localparam int unsigned WordAddrWidth = DEC_CODE_ADDR_W - 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // engine reads
    input  logic                       engine_want,
    input  logic                       engine_read,
    input  logic [  WordAddrWidth-1:0] engine_word,
    output logic [   2*EntryWidth-1:0] engine_data,
    output logic                       engine_stall,
    // host accesses
    input  logic                       code_req_valid,
    output logic                       code_req_ready,
    input  logic                       code_req_write,
    input  logic [DEC_CODE_ADDR_W-1:0] code_req_addr,
    input  logic [     EntryWidth-1:0] code_req_wdata,
    output logic                       code_resp_valid,
    output logic [     EntryWidth-1:0] code_resp_rdata
);

  localparam int unsigned RamWidth = 39;
  localparam int unsigned RamDepth = DEC_CODE_ENTRIES / 2;

  logic                     host_pending_q;
  logic                     host_write_q;
  logic                     host_odd_q;
  logic [WordAddrWidth-1:0] host_word_q;
  logic [   EntryWidth-1:0] host_wdata_q;
  logic                     resp_valid_q;
  logic [   EntryWidth-1:0] resp_rdata_q;

  logic                     host_take;
  logic                     host_merge;
  logic [ 2*EntryWidth-1:0] merged;

  logic                     ram_en;
  logic                     ram_we;
  logic [WordAddrWidth-1:0] ram_addr;
  logic [     RamWidth-1:0] ram_wdata;
  // verilator lint_off UNUSEDSIGNAL
  // the macro's spare bits
  logic [     RamWidth-1:0] ram_rdata;
  // verilator lint_on UNUSEDSIGNAL

  // the engine goes first, so a host access is taken only while it reads nothing
  assign code_req_ready = rst_n && !host_pending_q && !engine_want;
  assign host_take = code_req_valid && code_req_ready;

  // a write merges its entry into the word read in the cycle before
  assign host_merge = host_pending_q && host_write_q;
  assign engine_stall = host_merge;

  always_comb begin
    merged = ram_rdata[2*EntryWidth-1:0];
    if (host_odd_q) begin
      merged[EntryWidth+:EntryWidth] = host_wdata_q;
    end else begin
      merged[0+:EntryWidth] = host_wdata_q;
    end
  end

  // port arbitration
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = engine_word;
    ram_wdata = {(RamWidth - 2 * EntryWidth)'(0), merged};
    if (host_merge) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = host_word_q;
    end else if (host_take) begin
      ram_en   = 1'b1;
      ram_addr = code_req_addr[DEC_CODE_ADDR_W-1:1];
    end else if (engine_read) begin
      ram_en = 1'b1;
    end
  end

  rb_ram_sp #(
      .DEPTH(RamDepth),
      .WIDTH(RamWidth)
  ) u_code_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign engine_data = ram_rdata[2*EntryWidth-1:0];

  // host access in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_pending_q <= 1'b0;
      resp_valid_q   <= 1'b0;
    end else begin
      host_pending_q <= host_take;
      resp_valid_q   <= host_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (host_take) begin
      host_write_q <= code_req_write;
      host_odd_q   <= code_req_addr[0];
      host_word_q  <= code_req_addr[DEC_CODE_ADDR_W-1:1];
      host_wdata_q <= code_req_wdata;
    end
    if (host_pending_q) begin
      resp_rdata_q <= host_odd_q ? ram_rdata[EntryWidth+:EntryWidth] : ram_rdata[0+:EntryWidth];
    end
  end

  assign code_resp_valid = resp_valid_q;
  assign code_resp_rdata = resp_rdata_q;

endmodule
