module rb_code_chk
  import rb_pkg::*;
#(
    parameter int PORTS = 9,
    parameter int REQUEST_W = 1,
    parameter int HOST_W = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [     PORTS-1:0]                   req_valid,
    input logic [     PORTS-1:0]                   req_ready,
    input logic [     PORTS-1:0][CHIP_BEATS_W-1:0] req_beats,
    input logic [     PORTS-1:0][   REQUEST_W-1:0] req_payload,
    input logic [     PORTS-1:0]                   beat_valid,
    input logic [     PORTS-1:0]                   beat_last,
    input logic                                    host_valid,
    input logic                                    host_ready,
    input logic [    HOST_W-1:0]                   host_payload,
    input logic                                    host_held,
    input logic [CODE_BANKS-1:0]                   bank_host,
    input logic [CODE_BANKS-1:0][       PORTS-1:0] bank_grant,
    input logic [     PORTS-1:0]                   code_request,
    input logic [     PORTS-1:0]                   code_grant,
    input logic                                    host_slot,
    input logic [     PORTS-1:0]                   slot_request,
    input logic [     PORTS-1:0]                   slot_grant,
    input logic                                    host_sec,
    input logic [     PORTS-1:0]                   sec_request,
    input logic [     PORTS-1:0]                   sec_grant
);

  // host write port
  a_host_held :
  assert property (@(posedge clk) disable iff (!rst_n) host_valid && !host_ready |=> host_valid);

  a_host_stable :
  assert property (@(posedge clk) disable iff (!rst_n) host_valid && !host_ready |=> $stable(
      host_payload
  ));

  a_host_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !host_ready);

  a_host_write_drains :
  assert property (@(posedge clk) disable iff (!rst_n) host_held |=> !host_held);

  // one access per memory and cycle
  for (genvar bank = 0; bank < CODE_BANKS; bank++) begin : g_bank
    a_bank_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_grant[bank]));

    a_bank_host_first :
    assert property (@(posedge clk) disable iff (!rst_n) bank_host[bank] |-> bank_grant[bank] == '0);
  end

  a_slot_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_grant));

  a_slot_host_first :
  assert property (@(posedge clk) disable iff (!rst_n) host_slot |-> slot_grant == '0);

  a_slot_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_grant & ~slot_request) == '0);

  a_sec_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sec_grant));

  a_sec_host_first :
  assert property (@(posedge clk) disable iff (!rst_n) host_sec |-> sec_grant == '0);

  a_sec_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (sec_grant & ~sec_request) == '0);

  a_code_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (code_grant & ~code_request) == '0);

  // chip ports
  localparam int unsigned OutstandingW = CHIP_BEATS_W + 1;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [OutstandingW-1:0] outstanding_q;
    logic [OutstandingW-1:0] requested;

    assign requested = req_beats[port] == '0 ? OutstandingW'(1 << CHIP_BEATS_W) :
        {1'b0, req_beats[port]};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q - OutstandingW'(beat_valid[port]) +
            (req_valid[port] && req_ready[port] ? requested : '0);
      end
    end

    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && !req_ready[port] |=> req_valid[port]);

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && !req_ready[port] |=> $stable(
        req_payload[port]
    ));

    a_req_closed_in_reset :
    assert property (@(posedge clk) !rst_n |-> !req_ready[port]);

    a_no_beat_after_reset :
    assert property (@(posedge clk) !rst_n |=> !beat_valid[port]);

    a_beat_requested :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[port] |-> outstanding_q != '0);

    a_beat_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[port] |-> beat_last[port] == (outstanding_q == OutstandingW'(1)));

    a_one_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_ready[port] |->
        outstanding_q == '0 || (outstanding_q == OutstandingW'(1) && beat_valid[port]));

    c_window_back_to_back :
    cover property (@(posedge clk) disable iff (!rst_n)
        beat_valid[port] && beat_last[port] && req_valid[port] && req_ready[port]);
  end

endmodule
