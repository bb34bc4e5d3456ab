module tb_acq_fft;
  timeunit 1ns; timeprecision 1ps;

  import rb_acq_pkg::*;

  // testbench state starts at its declaration and is updated with blocking
  // assignments in clocked processes on purpose
  // verilator lint_off PROCASSINIT
  // verilator lint_off BLKSEQ

  localparam int MaxTransforms = 16;
  localparam int MaxSamples = MaxTransforms * FFT_POINTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic advance = 1'b0;
  cplx_t in_data = '0;
  fft_tag_t in_tag = '0;
  logic [FFT_LOG2-1:0] in_pos;
  logic out_valid;
  logic [FFT_LOG2-1:0] out_pos;
  cplx_t out_data;
  fft_tag_t out_tag;

  logic [31:0] in_mem[MaxSamples];
  logic [31:0] out_mem[MaxSamples];
  logic [15:0] ctl_mem[MaxTransforms+1];
  logic [15:0] tol_mem[MaxTransforms];
  string case_dir = "cases";
  int stall_percent = 0;
  int transforms = 0;
  int errors = 0;
  int received = 0;
  int worst[MaxTransforms];

  always #1.222 clk = ~clk;

  rb_acq_fft u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .in_data  (in_data),
      .in_tag   (in_tag),
      .in_pos   (in_pos),
      .out_valid(out_valid),
      .out_pos  (out_pos),
      .out_data (out_data),
      .out_tag  (out_tag)
  );

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  function automatic int magnitude(input int value);
    return value < 0 ? -value : value;
  endfunction

  // outputs against the expected spectrum
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      int transform;
      int index;
      int tolerance;
      int error_re;
      int error_im;
      cplx_t expected;
      transform = received / FFT_POINTS;
      index = received % FFT_POINTS;
      if (transform >= transforms) begin
        fail($sformatf("output %0d beyond the %0d transforms fed", received, transforms));
      end else begin
        expected  = cplx_t'(out_mem[received]);
        tolerance = int'(tol_mem[transform]);
        if (out_pos !== FFT_LOG2'(index))
          fail($sformatf("output %0d at position %0d", received, out_pos));
        if (out_tag.kind !== FRAME_SIGNAL || out_tag.inverse !== ctl_mem[transform+1][13]) begin
          fail($sformatf("output %0d carries tag %p", received, out_tag));
        end
        error_re = magnitude(int'(out_data.re) - int'(expected.re));
        error_im = magnitude(int'(out_data.im) - int'(expected.im));
        if ($isunknown(out_data) || error_re > tolerance || error_im > tolerance) begin
          fail($sformatf(
               "transform %0d position %0d: got (%0d, %0d), expected (%0d, %0d) within %0d",
               transform,
               index,
               out_data.re,
               out_data.im,
               expected.re,
               expected.im,
               tolerance
               ));
        end
        if (error_re > worst[transform]) worst[transform] = error_re;
        if (error_im > worst[transform]) worst[transform] = error_im;
      end
      received++;
    end
  end

  // Advance stays high from one sample to the next and drops only in a random stall. Verilator
  // commits two nonblocking writes from one process in a time step in source order, so a
  // drop after each sample would hide the next one.
  task automatic feed(input cplx_t data, input fft_tag_t tag);
    while (stall_percent > 0 && $urandom_range(
        99
    ) < stall_percent) begin
      advance <= 1'b0;
      @(posedge clk);
    end
    advance <= 1'b1;
    in_data <= data;
    in_tag  <= tag;
    @(posedge clk);
  endtask

  initial begin
    fft_tag_t tag;
    void'($value$plusargs("CASE_DIR=%s", case_dir));
    void'($value$plusargs("STALL=%d", stall_percent));
    $readmemh({case_dir, "/fft_in.hex"}, in_mem);
    $readmemh({case_dir, "/fft_out.hex"}, out_mem);
    $readmemh({case_dir, "/fft_ctl.hex"}, ctl_mem);
    $readmemh({case_dir, "/fft_tol.hex"}, tol_mem);
    transforms = int'(ctl_mem[0]);
    if (transforms < 1 || transforms > MaxTransforms)
      $fatal(1, "bad transform count %0d", transforms);

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (in_pos !== '0) fail("input position not zero after reset");

    for (int transform = 0; transform < transforms; transform++) begin
      tag = '{
          live: 1'b1,
          kind: FRAME_SIGNAL,
          inverse: ctl_mem[transform+1][13],
          mask: ctl_mem[transform+1][FFT_LOG2-1:0]
      };
      for (int index = 0; index < FFT_POINTS; index++) begin
        feed(cplx_t'(in_mem[transform*FFT_POINTS+index]), tag);
      end
    end

    // an idle frame pushes the last transform out
    tag = '{live: 1'b0, kind: FRAME_IDLE, inverse: 1'b0, mask: '0};
    for (int index = 0; index < FFT_POINTS + 200; index++) feed('0, tag);
    advance <= 1'b0;
    repeat (10) @(posedge clk);

    for (int transform = 0; transform < transforms; transform++) begin
      $display("transform %0d: largest difference %0d, tolerance %0d", transform, worst[transform],
               tol_mem[transform]);
    end
    if (received != transforms * FFT_POINTS) begin
      fail($sformatf("received %0d outputs, expected %0d", received, transforms * FFT_POINTS));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
