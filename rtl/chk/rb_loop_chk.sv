module rb_loop_chk
  import rb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         take_init,
    input logic                         take_disc,
    input logic                         init_valid,
    input logic                         init_ready,
    input logic        [      CH_W-1:0] init_ch,
    input logic        [     GEN_W-1:0] init_gen,
    input logic                         disc_valid,
    input logic                         disc_ready,
    input disc_t                        disc_data,
    input logic                         update_valid,
    input logic                         update_ready,
    input nco_update_t                  update_data,
    input logic                         ram_en,
    input logic                         ram_we,
    input logic                         reg_req_valid,
    input logic                         reg_req_ready,
    input logic                         reg_req_write,
    input logic        [REG_ADDR_W-1:0] reg_req_addr,
    input logic        [REG_DATA_W-1:0] reg_req_wdata,
    input logic        [REG_STRB_W-1:0] reg_req_wstrb,
    input logic                         reg_resp_valid,
    input logic                         rmw_busy,
    input logic                         status_read,
    input logic                         init_write,
    input logic                         closed_write,
    input logic                         irq_lock,
    input logic                         irq_coast_timeout
);

  localparam int InitCycles = 2;
  localparam int ClosedCycles = 19;
  localparam int RegAnswerCycles = 2;
  localparam int RegOpenW = 2;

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
  a_status_read_free :
  assert property (status_read |-> !take_disc && !init_write && !closed_write);

  // register port: one answer per access, in order, within two cycles
  logic [RegOpenW-1:0] reg_open_q;
  logic reg_take;

  assign reg_take = reg_req_valid && reg_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) reg_open_q <= '0;
    else reg_open_q <= reg_open_q + RegOpenW'(reg_take) - RegOpenW'(reg_resp_valid);
  end

  a_reg_answer_pending :
  assert property (reg_resp_valid |-> reg_open_q != '0);
  a_reg_one_open :
  assert property (reg_open_q <= RegOpenW'(1));
  a_reg_answered :
  assert property (reg_take |-> ##[1:RegAnswerCycles] reg_resp_valid);
  a_reg_not_with_take :
  assert property (reg_take |-> !take_disc);
  a_reg_hold :
  assert property (reg_req_valid && !reg_req_ready |=> reg_req_valid && $stable(
      {reg_req_write, reg_req_addr, reg_req_wdata, reg_req_wstrb}
  ));
  a_rmw_no_take :
  assert property (rmw_busy |-> !take_disc && !reg_req_ready);
  a_rmw_one_cycle :
  assert property (rmw_busy |=> !rmw_busy);

  // interrupt events leave with a taken update
  a_irq_with_update :
  assert property (irq_lock || irq_coast_timeout |-> update_valid && update_ready);

endmodule
