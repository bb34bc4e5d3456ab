module tb_rb_sync;
  timeunit 1ns; timeprecision 1ps;

  // testbench state starts at its declaration and is updated with blocking
  // assignments in clocked processes on purpose
  // verilator lint_off PROCASSINIT
  // verilator lint_off BLKSEQ
  // clock periods and reset lengths come from plusargs and are never zero
  // verilator lint_off ZERODLY
  // the testbench samples the asynchronous reset pin at clock edges on purpose
  // verilator lint_off SYNCASYNCNET

  localparam int Stages = 2;
  localparam int Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bit_in = 1'b0;
  logic bit_out;
  logic rst_in_n = 1'b0;
  logic rst_out_n;

  int errors = 0;
  int pulses = 0;
  int short_pulses = 0;
  realtime last_edge = 0.0;
  logic [Stages-1:0] bit_history = '0;
  int edges_since_release = 0;
  int edges_low = 0;
  bit pending_assert = 1'b0;
  bit settled = 1'b0;
  int edges_pending = 0;

  always #1.222 clk = ~clk;

  rb_sync_bit #(
      .STAGES(Stages)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (bit_in),
      .q    (bit_out)
  );

  rb_sync_rst #(
      .STAGES(Stages)
  ) u_dut_reset (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_out_n)
  );

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // bit synchronizer: exact delay of STAGES edges after reset
  always @(posedge clk) begin
    if (rst_n && bit_out !== bit_history[Stages-1]) begin
      fail($sformatf("bit synchronizer gave %b, expected %b", bit_out, bit_history[Stages-1]));
    end
    bit_history = rst_n ? {bit_history[Stages-2:0], bit_in} : '0;
    if ($urandom_range(3) == 0) bit_in <= ~bit_in;
  end

  // reset synchronizer: output moves only at clock edges
  always @(posedge clk) last_edge = $realtime;

  always @(rst_out_n) begin
    if ($realtime != last_edge) fail("reset output moved between clock edges");
  end

  always @(negedge rst_in_n) begin
    pending_assert = 1'b1;
    edges_pending = 0;
    edges_since_release = 0;
    pulses++;
  end

  always @(posedge clk) begin
    if (pending_assert) begin
      edges_pending++;
      if (!rst_out_n) pending_assert = 1'b0;
      else if (edges_pending > Stages + 1) fail("reset pulse not seen in time");
    end

    if (rst_in_n) edges_since_release++;
    else edges_since_release = 0;
    if (!rst_out_n && rst_in_n && edges_since_release > 2 * Stages + 1) begin
      fail("reset output held too long");
    end

    if (!rst_out_n) edges_low++;
    else if (edges_low != 0 && settled) begin
      if (edges_low < Stages) fail($sformatf("reset output low for only %0d edges", edges_low));
      edges_low = 0;
    end
  end

  initial begin
    // both chains start arbitrary, so checks begin once the pin has cleared them
    repeat (2 * Stages + 1) @(posedge clk);
    rst_n <= 1'b1;
    settled = 1'b1;
    #0.4 rst_in_n = 1'b1;

    repeat (Cycles / 20) begin
      repeat ($urandom_range(10, 30)) @(posedge clk);
      #($urandom_range(1, 2443) / 1000.0);
      rst_in_n = 1'b0;
      if ($urandom_range(1) == 1) begin
        #($urandom_range(20, 600) / 1000.0);
        short_pulses++;
      end else begin
        #($urandom_range(2444, 12000) / 1000.0);
      end
      rst_in_n = 1'b1;
      if ($urandom_range(7) == 0) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    repeat (20) @(posedge clk);
    if (!rst_out_n) fail("reset output still asserted at the end");
    $display("reset pulses %0d, of which %0d shorter than a clock period", pulses, short_pulses);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
