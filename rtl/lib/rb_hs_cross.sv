module rb_hs_cross #(
    parameter int WIDTH  = 32,
    parameter int STAGES = 2
) (
    input  logic             sclk,
    input  logic             srst_n,
    input  logic             s_valid,
    output logic             s_ready,
    input  logic [WIDTH-1:0] s_data,

    input  logic             dclk,
    input  logic             drst_n,
    output logic             d_valid,
    output logic [WIDTH-1:0] d_data
);

  logic source_request;
  logic dest_acknowledge;
  logic source_open;
  logic source_clear;
  logic dest_open;
  logic dest_clear;

  logic send_toggle_q;
  logic take_toggle_q;
  logic send_toggle_sync;
  logic take_toggle_sync;
  logic [WIDTH-1:0] hold_q;
  logic source_take;
  logic dest_take;
  logic d_valid_q;
  logic [WIDTH-1:0] d_data_q;

  // source-led flush
  rb_flush_lead #(
      .STAGES(STAGES)
  ) u_source_flush (
      .clk         (sclk),
      .rst_n       (srst_n),
      .follow_rst_n(drst_n),
      .follow_ack  (dest_acknowledge),
      .lead_req    (source_request),
      .open        (source_open),
      .clear       (source_clear)
  );

  rb_flush_follow #(
      .STAGES(STAGES)
  ) u_dest_flush (
      .clk       (dclk),
      .rst_n     (drst_n),
      .lead_req  (source_request),
      .follow_ack(dest_acknowledge),
      .open      (dest_open),
      .clear     (dest_clear)
  );

  // toggle synchronizers
  rb_sync_bit #(
      .STAGES(STAGES)
  ) u_send_toggle_sync (
      .clk  (dclk),
      .rst_n(drst_n),
      .d    (send_toggle_q),
      .q    (send_toggle_sync)
  );

  rb_sync_bit #(
      .STAGES(STAGES)
  ) u_take_toggle_sync (
      .clk  (sclk),
      .rst_n(srst_n),
      .d    (take_toggle_q),
      .q    (take_toggle_sync)
  );

  // source side
  assign s_ready = source_open && (send_toggle_q == take_toggle_sync);
  assign source_take = s_valid && s_ready;

  // the toggles are emptied in the clear step of the flush and never by
  // reset, so the far side never sees a toggle that carries no word
  always_ff @(posedge sclk) begin
    if (source_clear) begin
      send_toggle_q <= 1'b0;
    end else if (source_take) begin
      send_toggle_q <= ~send_toggle_q;
    end
  end

  always_ff @(posedge sclk) begin
    if (source_take) hold_q <= s_data;
  end

  // destination side
  assign dest_take = dest_open && (send_toggle_sync != take_toggle_q);

  always_ff @(posedge dclk) begin
    if (dest_clear) begin
      take_toggle_q <= 1'b0;
    end else if (dest_take) begin
      take_toggle_q <= ~take_toggle_q;
    end
  end

  always_ff @(posedge dclk) begin
    if (!drst_n) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= dest_take;
    end
  end

  // hold_q has been stable for the whole toggle latency when it is taken
  always_ff @(posedge dclk) begin
    if (dest_take) d_data_q <= hold_q;
  end

  assign d_valid = drst_n && d_valid_q;
  assign d_data  = d_data_q;

endmodule
