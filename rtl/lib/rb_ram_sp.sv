module rb_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int AddrWidth = $clog2(DEPTH);
  localparam int FlopLimitBits = 4096;
  localparam int ShapeCount = 6;
  localparam int ShapeDepth[ShapeCount] = '{256, 64, 256, 128, 2048, 256};
  localparam int ShapeWidth[ShapeCount] = '{256, 256, 32, 64, 39, 34};

  // macro shape that tiles DEPTH x WIDTH exactly with the fewest macros, or -1
  function automatic int pick_shape();
    int best = -1;
    int best_count = 0;
    for (int index = 0; index < ShapeCount; index++) begin
      if (DEPTH % ShapeDepth[index] == 0 && WIDTH % ShapeWidth[index] == 0) begin
        int count = (DEPTH / ShapeDepth[index]) * (WIDTH / ShapeWidth[index]);
        if (best < 0 || count < best_count) begin
          best = index;
          best_count = count;
        end
      end
    end
    return best;
  endfunction

  localparam bit UseFlops = DEPTH * WIDTH <= FlopLimitBits;
  localparam int Shape = UseFlops ? -1 : pick_shape();

  if (UseFlops) begin : g_flops
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) storage_q[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (en && !we) rdata_q <= storage_q[addr];
    end

    assign rdata = rdata_q;

  end else if (Shape >= 0) begin : g_macros
    localparam int MacroDepth = ShapeDepth[Shape];
    localparam int MacroWidth = ShapeWidth[Shape];
    localparam int MacroAddrWidth = $clog2(MacroDepth);
    localparam int Banks = DEPTH / MacroDepth;
    localparam int Slices = WIDTH / MacroWidth;
    localparam int BankWidth = Banks > 1 ? $clog2(Banks) : 1;

    logic [Banks-1:0] bank_enable;
    logic [WIDTH-1:0] bank_rdata  [Banks];

    // read data padded to every code of the bank register, so that no read passes the end
    localparam int BankSlots = 1 << BankWidth;
    logic [WIDTH-1:0] bank_rdata_pad[BankSlots];

    for (genvar slot = 0; slot < BankSlots; slot++) begin : g_bank_pad
      if (slot < Banks) begin : g_bank
        assign bank_rdata_pad[slot] = bank_rdata[slot];
      end else begin : g_none
        assign bank_rdata_pad[slot] = '0;
      end
    end
    logic [BankWidth-1:0] bank_select;
    logic [BankWidth-1:0] read_bank_q;

    // bank select
    if (Banks > 1) begin : g_bank_select
      assign bank_select = BankWidth'(addr[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_single_bank
      assign bank_select = '0;
    end

    always_comb begin
      for (int bank = 0; bank < Banks; bank++) begin
        bank_enable[bank] = en && (bank_select == BankWidth'(bank));
      end
    end

    // the read mux follows the bank of the last read, as the macros hold
    // their output while idle
    always_ff @(posedge clk) begin
      if (en && !we) read_bank_q <= bank_select;
    end

    assign rdata = bank_rdata_pad[read_bank_q];

    // macro tiles
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        if (Shape == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable[bank]),
              .we_in  (we),
              .addr_in(addr[MacroAddrWidth-1:0]),
              .wd_in  (wdata[slice*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[bank][slice*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable[bank]),
              .we_in  (we),
              .addr_in(addr[MacroAddrWidth-1:0]),
              .wd_in  (wdata[slice*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[bank][slice*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable[bank]),
              .we_in  (we),
              .addr_in(addr[MacroAddrWidth-1:0]),
              .wd_in  (wdata[slice*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[bank][slice*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 3) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable[bank]),
              .we_in  (we),
              .addr_in(addr[MacroAddrWidth-1:0]),
              .wd_in  (wdata[slice*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[bank][slice*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 4) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable[bank]),
              .we_in  (we),
              .addr_in(addr[MacroAddrWidth-1:0]),
              .wd_in  (wdata[slice*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[bank][slice*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 5) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable[bank]),
              .we_in  (we),
              .addr_in(addr[MacroAddrWidth-1:0]),
              .wd_in  (wdata[slice*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[bank][slice*MacroWidth+:MacroWidth])
          );
        end
      end
    end

  end else begin : g_no_fit
    $fatal(
        1,
        "rb_ram_sp: %0d x %0d is over %0d bits and no macro shape tiles it",
        DEPTH,
        WIDTH,
        FlopLimitBits
    );
  end

endmodule
