module rb_acq_fft_stage
  import rb_acq_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     advance,
    input  cplx_t    in_data,
    input  fft_tag_t in_tag,
    output cplx_t    out_data,
    output fft_tag_t out_tag
);

  localparam int unsigned Span = FFT_HALF >> STAGE;
  localparam int unsigned SpanW = $clog2(Span * 2);
  localparam int unsigned ProductW = 2 * FFT_W;
  localparam int unsigned SumW = ProductW + 1;
  localparam logic [FFT_LOG2-1:0] FirstPos = FFT_LOG2'(FFT_POINTS - stage_latency(STAGE));

  typedef struct packed {
    logic signed [ProductW-1:0] im_cos;
    logic signed [ProductW-1:0] re_sin;
    logic signed [ProductW-1:0] im_sin;
    logic signed [ProductW-1:0] re_cos;
  } products_t;

  logic [FFT_LOG2-1:0] pos_q;
  logic second_half;
  logic [TWIDDLE_INDEX_W-1:0] pair_index;
  logic [TWIDDLE_INDEX_W-1:0] twiddle_index;
  logic scale;
  cplx_t delayed;
  cplx_t delay_in;
  cplx_t butterfly_out;
  fft_tag_t diff_tag_q;

  // input position within the frame
  always_ff @(posedge clk) begin
    if (!rst_n) pos_q <= FirstPos;
    else if (advance) pos_q <= pos_q + 1'b1;
  end

  assign second_half = pos_q[SpanW-1];
  assign pair_index = pos_q[TWIDDLE_INDEX_W-1:0] & TWIDDLE_INDEX_W'(Span - 1);
  assign twiddle_index = TWIDDLE_INDEX_W'(32'(pair_index) << STAGE);
  assign scale = in_tag.mask[STAGE];

  // butterfly
  function automatic logic signed [FFT_W-1:0] sat16(input logic signed [FFT_W+1:0] value);
    if (value > $signed((FFT_W + 2)'(2 ** (FFT_W - 1) - 1))) return {1'b0, {(FFT_W - 1) {1'b1}}};
    if (value < -$signed((FFT_W + 2)'(2 ** (FFT_W - 1)))) return {1'b1, {(FFT_W - 1) {1'b0}}};
    return value[FFT_W-1:0];
  endfunction

  function automatic logic signed [FFT_W-1:0] halve(input logic signed [FFT_W:0] value,
                                                    input logic enable);
    logic signed [FFT_W+1:0] widened;
    widened = {value[FFT_W], value};
    if (enable) widened = (widened + (FFT_W + 2)'(1)) >>> 1;
    return sat16(widened);
  endfunction

  always_comb begin
    logic signed [FFT_W:0] sum_re;
    logic signed [FFT_W:0] sum_im;
    logic signed [FFT_W:0] dif_re;
    logic signed [FFT_W:0] dif_im;
    sum_re = (FFT_W + 1)'(delayed.re) + (FFT_W + 1)'(in_data.re);
    sum_im = (FFT_W + 1)'(delayed.im) + (FFT_W + 1)'(in_data.im);
    dif_re = (FFT_W + 1)'(delayed.re) - (FFT_W + 1)'(in_data.re);
    dif_im = (FFT_W + 1)'(delayed.im) - (FFT_W + 1)'(in_data.im);
    if (second_half) begin
      butterfly_out.re = halve(sum_re, scale);
      butterfly_out.im = halve(sum_im, scale);
      delay_in.re = halve(dif_re, scale);
      delay_in.im = halve(dif_im, scale);
    end else begin
      butterfly_out = delayed;
      delay_in = in_data;
    end
  end

  rb_acq_delay #(
      .SPAN(Span)
  ) u_delay (
      .clk     (clk),
      .advance (advance),
      .pos     (pos_q[SpanW-1:0]),
      .in_data (delay_in),
      .out_data(delayed)
  );

  // the differences leave in the first half of the next pair of spans
  always_ff @(posedge clk) begin
    if (!rst_n) diff_tag_q <= '0;
    else if (advance && second_half) diff_tag_q <= in_tag;
  end

  // twiddle pipeline
  localparam int unsigned TwiddleStages = 4;

  cplx_t data_q[TwiddleStages];
  fft_tag_t tag_q[TwiddleStages];
  logic [TwiddleStages-1:0] bypass_q;
  logic [TWIDDLE_INDEX_W-1:0] cos_index_q;
  logic [TWIDDLE_INDEX_W-1:0] sin_index_q;
  logic cos_negate_q;
  logic signed [TWIDDLE_W-1:0] cos_rom;
  logic signed [TWIDDLE_W-1:0] sin_rom;
  logic signed [TWIDDLE_W-1:0] cos_q;
  logic signed [TWIDDLE_W-1:0] sin_q;
  products_t products_q;
  logic signed [SumW-1:0] sum_re_q;
  logic signed [SumW-1:0] sum_im_q;
  cplx_t out_data_q;
  fft_tag_t out_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < TwiddleStages; index++) tag_q[index] <= '0;
      out_tag_q <= '0;
    end else if (advance) begin
      tag_q[0] <= second_half ? in_tag : diff_tag_q;
      for (int index = 1; index < TwiddleStages; index++) tag_q[index] <= tag_q[index-1];
      out_tag_q <= tag_q[TwiddleStages-1];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      data_q[0]   <= butterfly_out;
      bypass_q[0] <= second_half || twiddle_index == '0;
      if (twiddle_index <= TWIDDLE_INDEX_W'(FFT_POINTS / 4)) begin
        cos_index_q  <= twiddle_index;
        sin_index_q  <= TWIDDLE_INDEX_W'(FFT_POINTS / 4) - twiddle_index;
        cos_negate_q <= 1'b0;
      end else begin
        cos_index_q  <= TWIDDLE_INDEX_W'(FFT_POINTS / 2) - twiddle_index;
        sin_index_q  <= twiddle_index - TWIDDLE_INDEX_W'(FFT_POINTS / 4);
        cos_negate_q <= 1'b1;
      end
      for (int index = 1; index < TwiddleStages; index++) begin
        data_q[index]   <= data_q[index-1];
        bypass_q[index] <= bypass_q[index-1];
      end
    end
  end

  rb_acq_twiddle_rom u_cos_rom (
      .index(cos_index_q),
      .value(cos_rom)
  );

  rb_acq_twiddle_rom u_sin_rom (
      .index(sin_index_q),
      .value(sin_rom)
  );

  always_ff @(posedge clk) begin
    if (advance) begin
      cos_q <= cos_negate_q ? -cos_rom : cos_rom;
      sin_q <= sin_rom;
      products_q.re_cos <= data_q[1].re * cos_q;
      products_q.im_sin <= data_q[1].im * sin_q;
      products_q.re_sin <= data_q[1].re * sin_q;
      products_q.im_cos <= data_q[1].im * cos_q;
      if (tag_q[2].inverse) begin
        sum_re_q <= SumW'(products_q.re_cos) - SumW'(products_q.im_sin);
        sum_im_q <= SumW'(products_q.im_cos) + SumW'(products_q.re_sin);
      end else begin
        sum_re_q <= SumW'(products_q.re_cos) + SumW'(products_q.im_sin);
        sum_im_q <= SumW'(products_q.im_cos) - SumW'(products_q.re_sin);
      end
      if (bypass_q[TwiddleStages-1]) begin
        out_data_q <= data_q[TwiddleStages-1];
      end else begin
        out_data_q.re <= round_product(sum_re_q);
        out_data_q.im <= round_product(sum_im_q);
      end
    end
  end

  function automatic logic signed [FFT_W-1:0] round_product(input logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] rounded;
    rounded = (value + SumW'(2 ** (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC;
    if (rounded > $signed(SumW'(2 ** (FFT_W - 1) - 1))) return {1'b0, {(FFT_W - 1) {1'b1}}};
    if (rounded < -$signed(SumW'(2 ** (FFT_W - 1)))) return {1'b1, {(FFT_W - 1) {1'b0}}};
    return rounded[FFT_W-1:0];
  endfunction

  assign out_data = out_data_q;
  assign out_tag  = out_tag_q;

endmodule
