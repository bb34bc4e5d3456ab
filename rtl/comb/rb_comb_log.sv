module rb_comb_log
  import rb_pkg::*;
#(
    parameter int VALUE_W = 64,
    parameter int LOG_W   = 19
) (
    input  logic               clk,
    input  logic [VALUE_W-1:0] value,
    output logic [  LOG_W-1:0] log2
);

  localparam int TopW = $clog2(VALUE_W);
  localparam int IndexW = $clog2(CN0_LOG_STEPS);
  localparam int StepW = CN0_LOG_FRAC_W - IndexW;
  localparam int ProductW = CN0_LOG_ENTRY_W + StepW;

  // leading one and fraction
  logic [TopW-1:0] top;
  // verilator lint_off UNUSEDSIGNAL
  // only the fraction bits below the leading one are kept
  logic [VALUE_W-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL
  logic [TopW-1:0] top_q;
  logic [CN0_LOG_FRAC_W-1:0] fraction_q;

  always_comb begin
    top = '0;
    for (int index = 0; index < VALUE_W; index++) begin
      if (value[index]) top = TopW'(index);
    end
    normalized = value << (TopW'(VALUE_W - 1) - top);
  end

  always_ff @(posedge clk) begin
    top_q      <= top;
    fraction_q <= normalized[VALUE_W-2-:CN0_LOG_FRAC_W];
  end

  // table entry and interpolation product
  logic [IndexW-1:0] index;
  logic [StepW-1:0] step;
  logic [CN0_LOG_ENTRY_W-1:0] entry;
  logic [CN0_LOG_ENTRY_W-1:0] entry_next;
  logic [CN0_LOG_ENTRY_W-1:0] slope;
  logic [LOG_W-1:0] base_q;
  logic [ProductW-1:0] product_q;

  assign index = fraction_q[CN0_LOG_FRAC_W-1-:IndexW];
  assign step  = fraction_q[StepW-1:0];

  always_comb begin
    entry = '0;
    entry_next = '0;
    for (int position = 0; position < CN0_LOG_STEPS; position++) begin
      if (index == IndexW'(position)) begin
        entry = CN0_LOG_TABLE[position];
        entry_next = CN0_LOG_TABLE[position+1];
      end
    end
    slope = entry_next - entry;
  end

  always_ff @(posedge clk) begin
    base_q    <= {top_q, CN0_LOG_FRAC_W'(0)} + LOG_W'(entry);
    product_q <= ProductW'(slope) * ProductW'(step);
  end

  // interpolated logarithm
  always_ff @(posedge clk) begin
    log2 <= base_q + LOG_W'(product_q >> StepW);
  end

endmodule
