module tb_dec_gf_check;
  timeunit 1ns; timeprecision 1ps;
  import rb_pkg::*;
  import rb_dec_pkg::*;

  // cycles from in_last to out_last after which a row counts as hung
  localparam int RowCyclesLimit = 1000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1.222 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // design
  logic       in_valid = 1'b0;
  gf_vector_t in_vector = '0;
  logic       in_last = 1'b0;
  logic       out_valid;
  gf_vector_t out_vector;
  logic       out_last;

  rb_dec_gf_check u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_vector (in_vector),
      .in_last   (in_last),
      .out_valid (out_valid),
      .out_vector(out_vector),
      .out_last  (out_last)
  );

  // the row in flight
  int row_degree;
  int row_input[GF_DEGREE_MAX][GF_SIZE];
  int row_expected[GF_DEGREE_MAX][GF_SIZE];
  int row_index = -1;
  logic row_open = 1'b0;
  logic row_sent = 1'b0;
  int outputs_seen = 0;
  longint in_last_cycle = 0;

  int errors = 0;
  int row_count = 0;
  int rows_checked = 0;
  int rows_reset = 0;
  int gaps = 0;
  int idle_max = 3;
  int gap_percent = 0;
  int reset_percent = 0;
  int latency_four_max = 210;
  int latency_min[GF_DEGREE_MAX+1];
  int latency_max[GF_DEGREE_MAX+1];
  int latency_rows[GF_DEGREE_MAX+1];

  task automatic fail(input string message);
    errors++;
    $error("%0d: row %0d: %s", cycle, row_index, message);
  endtask

  // output checks, on the values of the cycle before the clock edge
  task automatic monitor();
    int latency;
    if (in_valid && in_last) in_last_cycle = cycle;
    if (!out_valid) begin
      if (row_open && outputs_seen > 0) fail("a gap in the outputs of a row");
      return;
    end
    if (!row_open) begin
      fail("an output with no row open");
      return;
    end
    if (!row_sent) fail("an output before the last vector of its row");
    if (outputs_seen >= row_degree) begin
      fail("more outputs than entries");
      return;
    end
    for (int element = 0; element < GF_SIZE; element++) begin
      int expected = row_expected[outputs_seen][element];
      if (expected >= 0 && int'(out_vector[element]) != expected) begin
        fail($sformatf(
             "output %0d of %0d, element %0d is %0d, expected %0d",
             outputs_seen,
             row_degree,
             element,
             out_vector[element],
             expected
             ));
        break;
      end
    end
    if (out_last != (outputs_seen == row_degree - 1)) begin
      fail($sformatf("out_last %0d at output %0d of %0d", out_last, outputs_seen, row_degree));
    end
    outputs_seen++;
    if (out_last) begin
      latency = int'(cycle - in_last_cycle);
      if (latency < latency_min[row_degree]) latency_min[row_degree] = latency;
      if (latency > latency_max[row_degree]) latency_max[row_degree] = latency;
      latency_rows[row_degree]++;
      rows_checked++;
      row_open = 1'b0;
    end
  endtask

  // The monitor runs in the driver's process, right after the edge. In a block of its own it
  // would race the driver for the row state at out_last, and the next row's start would depend
  // on the simulator's process order.
  task automatic step();
    @(posedge clk);
    if (rst_n) monitor();
  endtask

  // case file
  int fd;

  function automatic int read_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "case file ends early");
    return value;
  endfunction

  task automatic read_row();
    string tag;
    if ($fscanf(fd, "%s", tag) != 1 || tag != "row") $fatal(1, "bad row line");
    row_degree = read_int();
    if (row_degree < 1 || row_degree > GF_DEGREE_MAX) $fatal(1, "bad row length %0d", row_degree);
    for (int entry = 0; entry < row_degree; entry++) begin
      for (int element = 0; element < GF_SIZE; element++) begin
        row_input[entry][element] = read_int();
      end
    end
    for (int entry = 0; entry < row_degree; entry++) begin
      for (int element = 0; element < GF_SIZE; element++) begin
        row_expected[entry][element] = read_int();
      end
    end
  endtask

  task automatic drive_vector(input int entry);
    in_valid <= 1'b1;
    in_last  <= entry == row_degree - 1;
    for (int element = 0; element < GF_SIZE; element++) begin
      in_vector[element] <= GF_VALUE_W'(row_input[entry][element]);
    end
  endtask

  task automatic drive_idle();
    in_valid  <= 1'b0;
    in_last   <= 1'b0;
    in_vector <= {GF_SIZE{GF_VALUE_W'($urandom())}};
  endtask

  // Send the row, with gaps, and wait for its outputs. A reset at a random cycle drops it. With
  // release set, the reset ends at the clock edge that presents the first vector.
  // Every input is written at most once a cycle, and the row ends with the inputs idle from the
  // loop's last pass. Verilator keeps the first of two non-blocking writes to one variable in a
  // time step when the writing process waits on the clock, so a second write would be lost.
  task automatic run_row(input bit release_reset, output bit was_reset);
    int next = 0;
    int elapsed = 0;
    int reset_at = -1;
    was_reset = 1'b0;
    // half the resets fall while the row is still coming in
    if ($urandom_range(99) < reset_percent) begin
      if ($urandom_range(1)) reset_at = $urandom_range(1, 2 * row_degree);
      else reset_at = $urandom_range(1, 2 * row_degree + 9 * (GF_SIZE + 2));
    end
    outputs_seen = 0;
    row_sent = 1'b0;
    while (next < row_degree || row_open) begin
      if (next < row_degree) begin
        if (next > 0 && $urandom_range(99) < gap_percent) begin
          drive_idle();
          gaps++;
        end else begin
          drive_vector(next);
          if (next == 0) row_open = 1'b1;
          if (next == row_degree - 1) row_sent = 1'b1;
          next++;
        end
      end else begin
        drive_idle();
      end
      if (release_reset) begin
        rst_n <= 1'b1;
        release_reset = 1'b0;
      end
      step();
      elapsed++;
      if (row_sent && cycle - in_last_cycle > longint'(RowCyclesLimit)) begin
        fail("no out_last");
        $fatal(1, "TEST FAILED: a row hung");
      end
      if (elapsed == reset_at) begin
        rst_n <= 1'b0;
        drive_idle();
        repeat ($urandom_range(3, 1)) step();
        row_open = 1'b0;
        rows_reset++;
        was_reset = 1'b1;
        return;
      end
    end
  endtask

  initial begin
    longint limit;
    if (!$value$plusargs("LIMIT=%d", limit)) limit = 5000000;
    wait (cycle > limit);
    $fatal(1, "watchdog after %0d cycles", limit);
  end

  initial begin
    string case_dir;
    bit    after_reset;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "no +CASE_DIR");
    void'($value$plusargs("IDLE_MAX=%d", idle_max));
    void'($value$plusargs("GAP_RATE=%d", gap_percent));
    void'($value$plusargs("RESET_RATE=%d", reset_percent));
    void'($value$plusargs("LATENCY_FOUR_MAX=%d", latency_four_max));
    fd = $fopen({case_dir, "/rows.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/rows.txt", case_dir);
    if ($fscanf(fd, "%d", row_count) != 1) $fatal(1, "bad row count");
    if (row_count == 0) $fatal(1, "no rows");
    for (int degree = 0; degree <= GF_DEGREE_MAX; degree++) begin
      latency_min[degree]  = RowCyclesLimit;
      latency_max[degree]  = 0;
      latency_rows[degree] = 0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    step();

    after_reset = 1'b0;
    for (int n = 0; n < row_count; n++) begin
      read_row();
      row_index = n;
      if (!after_reset) begin
        repeat ($urandom_range(idle_max)) step();
      end
      run_row(after_reset, after_reset);
    end
    if (after_reset) begin
      rst_n <= 1'b1;
      step();
    end
    repeat (8) step();
    $fclose(fd);

    $display("%0d rows, %0d checked, %0d dropped by a reset, %0d input gaps", row_count,
             rows_checked, rows_reset, gaps);
    $display("cycles from in_last to out_last by entries:");
    for (int degree = 1; degree <= GF_DEGREE_MAX; degree++) begin
      if (latency_rows[degree] > 0) begin
        $display("  %0d entries: %0d rows, %0d to %0d cycles", degree, latency_rows[degree],
                 latency_min[degree], latency_max[degree]);
      end
    end
    if (latency_rows[4] == 0) begin
      fail("no row of four entries was checked");
    end else if (latency_max[4] > latency_four_max) begin
      fail($sformatf("four entries took %0d cycles, target %0d", latency_max[4], latency_four_max));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
