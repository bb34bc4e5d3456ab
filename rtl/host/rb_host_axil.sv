module rb_host_axil
  import rb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite request channels
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,

    // next access
    input  logic                   idle,
    output logic                   start_write,
    output logic                   start_read,
    output logic [AXIL_ADDR_W-1:0] aw_addr,
    output logic [AXIL_ADDR_W-1:0] ar_addr,
    output logic [AXIL_DATA_W-1:0] w_data,
    output logic [AXIL_STRB_W-1:0] w_strb
);

  logic aw_full_q;
  logic w_full_q;
  logic ar_full_q;
  logic last_was_read_q;

  assign s_axil_awready = rst_n && !aw_full_q;
  assign s_axil_wready = rst_n && !w_full_q;
  assign s_axil_arready = rst_n && !ar_full_q;

  // a write and a read that wait together alternate, a write first after reset
  assign start_write = idle && aw_full_q && w_full_q && (!ar_full_q || last_was_read_q);
  assign start_read = idle && ar_full_q && !start_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q <= 1'b0;
      ar_full_q <= 1'b0;
      last_was_read_q <= 1'b1;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_full_q <= 1'b1;
      else if (start_write) aw_full_q <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_full_q <= 1'b1;
      else if (start_write) w_full_q <= 1'b0;
      if (s_axil_arvalid && s_axil_arready) ar_full_q <= 1'b1;
      else if (start_read) ar_full_q <= 1'b0;
      if (start_write) last_was_read_q <= 1'b0;
      else if (start_read) last_was_read_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr <= s_axil_awaddr;
    if (s_axil_arvalid && s_axil_arready) ar_addr <= s_axil_araddr;
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

endmodule
