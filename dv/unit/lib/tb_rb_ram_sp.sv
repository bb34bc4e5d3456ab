module tb_rb_ram_sp;
  timeunit 1ns; timeprecision 1ps;

  // testbench state starts at its declaration and is updated with blocking
  // assignments in clocked processes on purpose
  // verilator lint_off PROCASSINIT
  // verilator lint_off BLKSEQ
  // clock periods and reset lengths come from plusargs and are never zero
  // verilator lint_off ZERODLY

  localparam int ShapeCount = 3;
  localparam int Depths[ShapeCount] = '{64, 512, 384};
  localparam int Widths[ShapeCount] = '{48, 512, 64};
  localparam int Cycles = 20000;

  logic clk = 1'b0;
  int cycle = 0;
  int errors = 0;
  int checks[ShapeCount];

  always #1.222 clk = ~clk;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  for (genvar shape = 0; shape < ShapeCount; shape++) begin : g_shape
    localparam int Depth = Depths[shape];
    localparam int Width = Widths[shape];
    localparam int AddrWidth = $clog2(Depth);

    logic en = 1'b0;
    logic we = 1'b0;
    logic [AddrWidth-1:0] addr = '0;
    logic [Width-1:0] wdata = '0;
    logic [Width-1:0] rdata;

    logic [Width-1:0] reference[Depth];
    bit written[Depth] = '{default: 1'b0};
    bit expect_known = 1'b0;
    logic [Width-1:0] expected;
    int next_fill = 0;

    rb_ram_sp #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    function automatic logic [Width-1:0] random_word();
      logic [Width-1:0] word;
      for (int bit_index = 0; bit_index < Width; bit_index++) word[bit_index] = 1'($urandom());
      return word;
    endfunction

    always @(posedge clk) begin
      // check the word read in the previous cycle, or the one still held
      if (expect_known) begin
        checks[shape]++;
        if (rdata !== expected) begin
          fail($sformatf("%0dx%0d: read %h, expected %h", Depth, Width, rdata, expected));
        end
      end

      // update the reference with the operation of this cycle
      if (en && we) begin
        reference[addr] = wdata;
        written[addr] = 1'b1;
        expect_known = 1'b0;
      end else if (en) begin
        expect_known = written[addr];
        expected = reference[addr];
      end

      // next operation: fill first, then random traffic with idle cycles
      if (next_fill < Depth) begin
        en <= 1'b1;
        we <= 1'b1;
        addr <= AddrWidth'(next_fill);
        wdata <= random_word();
        next_fill++;
      end else begin
        en <= $urandom_range(3) != 0;
        we <= $urandom_range(2) == 0;
        addr <= AddrWidth'($urandom_range(Depth - 1));
        wdata <= random_word();
      end
    end
  end

  initial begin
    repeat (Cycles) begin
      @(posedge clk);
      cycle++;
    end
    for (int shape = 0; shape < ShapeCount; shape++) begin
      $display("shape %0dx%0d: %0d reads checked", Depths[shape], Widths[shape], checks[shape]);
      if (checks[shape] < Cycles / 4) fail("too few reads checked");
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
