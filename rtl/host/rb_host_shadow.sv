module rb_host_shadow
  import rb_pkg::*;
#(
    parameter int unsigned ROWS = 64
) (
    input logic clk,
    input logic rst_n,

    // one access a cycle
    input  logic                    read,
    input  logic                    write,
    input  logic                    rows_read,
    input  logic [$clog2(ROWS)-1:0] addr,
    input  logic [$clog2(ROWS)-1:0] rows_addr,
    input  logic [SHADOW_ROW_W-1:0] wdata,
    output logic [SHADOW_ROW_W-1:0] rdata,
    output logic                    clear_done
);

  localparam int unsigned RowW = $clog2(ROWS);

  logic ram_en;
  logic ram_we;
  logic [RowW-1:0] ram_addr;
  logic [SHADOW_ROW_W-1:0] ram_wdata;
  logic [RowW-1:0] clear_row_q;

  // zero fill after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_done  <= 1'b0;
      clear_row_q <= '0;
    end else if (!clear_done) begin
      clear_row_q <= clear_row_q + RowW'(1);
      if (clear_row_q == RowW'(ROWS - 1)) clear_done <= 1'b1;
    end
  end

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = addr;
    ram_wdata = wdata;
    if (!clear_done) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = clear_row_q;
      ram_wdata = '0;
    end else if (read) begin
      ram_en = 1'b1;
    end else if (write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end else if (rows_read) begin
      ram_en   = 1'b1;
      ram_addr = rows_addr;
    end
  end

  rb_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(SHADOW_ROW_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(rdata)
  );

endmodule
