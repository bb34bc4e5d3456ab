module rb_dec_gf
  import rb_pkg::*;
  import rb_dec_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // codeword start and end
    input  logic                            start_valid,
    output logic                            start_ready,
    // verilator lint_off UNUSEDSIGNAL
    // the convolutional fields
    input  dec_code_t                       start_code,
    input  logic      [ DEC_BUF_ADDR_W-1:0] start_base,
    // verilator lint_on UNUSEDSIGNAL
    output logic                            done_valid,
    output logic                            done_syndrome_zero,
    output logic      [    LDPC_ITER_W-1:0] done_iterations,
    // job buffer
    output logic                            buf_rd_en,
    output logic      [ DEC_BUF_ADDR_W-4:0] buf_rd_addr,
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [               31:0] buf_rd_data,
    // verilator lint_on UNUSEDSIGNAL
    // decoded bits
    output logic                            bit_valid,
    output logic      [DEC_PART_BITS_W-1:0] bit_addr,
    output logic                            bit_value,
    // code memory read port
    output logic                            code_want,
    output logic                            code_read,
    output logic      [DEC_CODE_ADDR_W-2:0] code_word,
    // verilator lint_off UNUSEDSIGNAL
    input  logic      [               35:0] code_data,
    input  logic                            code_stall
    // verilator lint_on UNUSEDSIGNAL
);

  logic busy_q;
  logic start_take;

  assign start_ready = rst_n && !busy_q;
  assign start_take  = start_valid && start_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start_take) begin
      busy_q <= 1'b1;
    end else begin
      busy_q <= 1'b0;
    end
  end

  assign done_valid         = busy_q;
  assign done_syndrome_zero = 1'b0;
  assign done_iterations    = '0;
  assign buf_rd_en          = 1'b0;
  assign buf_rd_addr        = '0;
  assign bit_valid          = 1'b0;
  assign bit_addr           = '0;
  assign bit_value          = 1'b0;
  assign code_want          = 1'b0;
  assign code_read          = 1'b0;
  assign code_word          = '0;

endmodule
