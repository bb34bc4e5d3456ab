module rb_afifo #(
    parameter int WIDTH      = 32,
    parameter int DEPTH_LOG2 = 3,
    parameter int STAGES     = 2
) (
    input  logic             wclk,
    input  logic             wrst_n,
    input  logic             w_valid,
    output logic             w_ready,
    input  logic [WIDTH-1:0] w_data,

    input  logic             rclk,
    input  logic             rrst_n,
    output logic             r_valid,
    input  logic             r_ready,
    output logic [WIDTH-1:0] r_data
);

  localparam int PointerWidth = DEPTH_LOG2 + 1;
  localparam int Depth = 1 << DEPTH_LOG2;
  localparam logic [PointerWidth-1:0] FullMask = PointerWidth'(3) << (PointerWidth - 2);

  logic [WIDTH-1:0] storage_q[Depth];

  logic write_request;
  logic read_acknowledge;
  logic write_open;
  logic write_clear;
  logic read_open;
  logic read_clear;

  logic [PointerWidth-1:0] write_bin_q;
  logic [PointerWidth-1:0] write_gray_q;
  logic [PointerWidth-1:0] write_bin_next;
  logic [PointerWidth-1:0] read_gray_sync;
  logic write_full;
  logic write_push;

  logic [PointerWidth-1:0] read_bin_q;
  logic [PointerWidth-1:0] read_gray_q;
  logic [PointerWidth-1:0] read_bin_next;
  logic [PointerWidth-1:0] write_gray_sync;
  logic read_empty;
  logic read_pop;

  // write-led flush
  rb_flush_lead #(
      .STAGES(STAGES)
  ) u_write_flush (
      .clk         (wclk),
      .rst_n       (wrst_n),
      .follow_rst_n(rrst_n),
      .follow_ack  (read_acknowledge),
      .lead_req    (write_request),
      .open        (write_open),
      .clear       (write_clear)
  );

  rb_flush_follow #(
      .STAGES(STAGES)
  ) u_read_flush (
      .clk       (rclk),
      .rst_n     (rrst_n),
      .lead_req  (write_request),
      .follow_ack(read_acknowledge),
      .open      (read_open),
      .clear     (read_clear)
  );

  // pointer synchronizers
  for (genvar bit_index = 0; bit_index < PointerWidth; bit_index++) begin : g_pointer_sync
    rb_sync_bit #(
        .STAGES(STAGES)
    ) u_read_to_write (
        .clk  (wclk),
        .rst_n(wrst_n),
        .d    (read_gray_q[bit_index]),
        .q    (read_gray_sync[bit_index])
    );

    rb_sync_bit #(
        .STAGES(STAGES)
    ) u_write_to_read (
        .clk  (rclk),
        .rst_n(rrst_n),
        .d    (write_gray_q[bit_index]),
        .q    (write_gray_sync[bit_index])
    );
  end

  // write side
  assign write_full = write_gray_q == (read_gray_sync ^ FullMask);
  assign w_ready = write_open && !write_full;
  assign write_push = w_valid && w_ready;
  assign write_bin_next = write_bin_q + PointerWidth'(1);

  // both pointers are emptied in the clear step of the flush and never by
  // reset, so a pointer that the far side may still trust never jumps
  always_ff @(posedge wclk) begin
    if (write_clear) begin
      write_bin_q  <= '0;
      write_gray_q <= '0;
    end else if (write_push) begin
      write_bin_q  <= write_bin_next;
      write_gray_q <= write_bin_next ^ (write_bin_next >> 1);
    end
  end

  always_ff @(posedge wclk) begin
    if (write_push) storage_q[write_bin_q[DEPTH_LOG2-1:0]] <= w_data;
  end

  // read side
  assign read_empty = read_gray_q == write_gray_sync;
  assign r_valid = read_open && !read_empty;
  assign read_pop = r_valid && r_ready;
  assign read_bin_next = read_bin_q + PointerWidth'(1);
  assign r_data = storage_q[read_bin_q[DEPTH_LOG2-1:0]];

  always_ff @(posedge rclk) begin
    if (read_clear) begin
      read_bin_q  <= '0;
      read_gray_q <= '0;
    end else if (read_pop) begin
      read_bin_q  <= read_bin_next;
      read_gray_q <= read_bin_next ^ (read_bin_next >> 1);
    end
  end

  initial begin
    if (DEPTH_LOG2 < 1) $fatal(1, "rb_afifo needs DEPTH_LOG2 of at least 1");
  end

endmodule
