module rb_loop_chk
  import rb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    take_init,
    input logic                    take_disc,
    input logic                    init_valid,
    input logic                    init_ready,
    input logic        [ CH_W-1:0] init_ch,
    input logic        [GEN_W-1:0] init_gen,
    input logic                    disc_valid,
    input logic                    disc_ready,
    input disc_t                   disc_data,
    input logic                    update_valid,
    input logic                    update_ready,
    input nco_update_t             update_data,
    input logic                    ram_en,
    input logic                    ram_we
);

  localparam int InitCycles = 2;
  localparam int ClosedCycles = 19;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one request at a time, each answered once
  logic busy_q;
  logic [CH_W-1:0] channel_q;
  logic [GEN_W-1:0] gen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      if (update_valid && update_ready) busy_q <= 1'b0;
      if (take_init || take_disc) busy_q <= 1'b1;
    end
    if (take_init) begin
      channel_q <= init_ch;
      gen_q <= init_gen;
    end
    if (take_disc) begin
      channel_q <= disc_data.ch;
      gen_q <= disc_data.gen;
    end
  end

  a_one_take :
  assert property (!(take_init && take_disc));
  a_take_idle :
  assert property (take_init || take_disc |-> !busy_q);
  a_ready_is_take :
  assert property (init_ready == take_init && disc_ready == take_disc);
  a_update_answers :
  assert property (update_valid |-> busy_q);
  a_update_channel :
  assert property (update_valid |-> update_data.ch == channel_q && update_data.gen == gen_q);
  a_update_write :
  assert property (update_valid |-> update_data.write);
  a_init_offered :
  assert property (take_init |-> ##InitCycles update_valid);
  a_disc_offered :
  assert property (take_disc |-> ##[1:ClosedCycles] update_valid);

  // handshakes
  a_update_hold :
  assert property (update_valid && !update_ready |=> update_valid);
  a_update_stable :
  assert property (update_valid && !update_ready |=> $stable(update_data));
  a_init_hold :
  assert property (init_valid && !init_ready |=> init_valid && $stable(
      init_ch
  ) && $stable(
      init_gen
  ));
  a_disc_hold :
  assert property (disc_valid && !disc_ready |=> disc_valid && $stable(disc_data));

  // state RAM
  a_ram_write_enabled :
  assert property (ram_we |-> ram_en);

endmodule
