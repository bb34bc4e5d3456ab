module rb_cover_sync_search
  import rb_pkg::*;
#(
    parameter int unsigned CHANNELS = 80
) (
    input logic            clk,
    input logic            rst_n,
    input logic            request_valid,
    input logic            request_queued,
    input logic            drop_valid,
    input logic [CH_W-1:0] drop_ch,
    input logic            search_drop,
    input logic            search_lock,
    input logic            magnitude,
    input logic            write_held,
    input logic [CH_W-1:0] write_ch,
    input logic            consume_valid,
    input logic [CH_W-1:0] consume_ch
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // channels whose result write waited behind a lookup
  logic [(1<<CH_W)-1:0] waited_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (consume_valid && consume_ch == CH_W'(ch)) waited_q[ch] <= 1'b0;
        if (drop_valid && drop_ch == CH_W'(ch)) waited_q[ch] <= 1'b0;
        if (write_held && write_ch == CH_W'(ch)) waited_q[ch] <= 1'b1;
      end
    end
  end

  // windows that lock
  c_window_lock_signed :
  cover property (search_lock && !magnitude);
  c_window_lock_magnitude :
  cover property (search_lock && magnitude);

  // requests and searches meeting a window or a drop
  c_request_replaced :
  cover property (request_valid && request_queued);
  c_search_dropped :
  cover property (search_drop);
  c_lock_after_result_waited :
  cover property (consume_valid && waited_q[consume_ch]);

endmodule
