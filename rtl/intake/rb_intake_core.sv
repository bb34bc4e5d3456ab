module rb_intake_core
  import rb_pkg::*;
#(
    parameter int unsigned TAG_W   = 4,
    parameter int unsigned COUNT_W = 32
) (
    input logic     clk,
    input logic     rst_n,
    input e5_mode_t cfg_e5_mode,
    input logic     cfg_req,

    output logic                 send_valid,
    input  logic                 send_ready,
    output logic     [TAG_W-1:0] send_tag,
    output e5_mode_t             send_mode,

    input logic                   status_valid,
    input logic                   status_open,
    input logic     [  TAG_W-1:0] status_tag,
    input e5_mode_t               status_mode,
    input logic     [COUNT_W-1:0] status_l1_drops,
    input logic     [COUNT_W-1:0] status_e5_drops,

    input  logic   l1_r_valid,
    output logic   l1_r_ready,
    input  group_t l1_r_group,
    input  logic   e5_r_valid,
    output logic   e5_r_ready,
    input  group_t e5_r_group,

    rb_group_if.source l1_group,
    rb_group_if.source e5_group,

    output e5_mode_t               fe_e5_mode,
    output logic                   fe_configured,
    output logic     [COUNT_W-1:0] l1_drop_count,
    output logic     [COUNT_W-1:0] e5_drop_count
);

  logic [TAG_W-1:0] tag_q;
  e5_mode_t mode_q;
  logic fe_open_q;
  logic [TAG_W-1:0] fe_tag_q;
  e5_mode_t fe_mode_q;
  logic path_open_q;

  // host request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q  <= '0;
      mode_q <= E5_FULL_BAND;
    end else if (cfg_req) begin
      tag_q  <= tag_q + TAG_W'(1);
      mode_q <= cfg_e5_mode;
    end
  end

  // settings resent continuously
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_tag  <= '0;
      send_mode <= E5_FULL_BAND;
    end else if (send_ready) begin
      send_tag  <= tag_q;
      send_mode <= mode_q;
    end
  end

  assign send_valid = rst_n;

  // front-end status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fe_open_q     <= 1'b0;
      fe_tag_q      <= '0;
      fe_mode_q     <= E5_FULL_BAND;
      l1_drop_count <= '0;
      e5_drop_count <= '0;
    end else if (status_valid) begin
      fe_open_q     <= status_open;
      fe_tag_q      <= status_tag;
      fe_mode_q     <= status_mode;
      l1_drop_count <= status_l1_drops;
      e5_drop_count <= status_e5_drops;
    end
  end

  assign fe_configured = fe_open_q && fe_tag_q == tag_q && fe_mode_q == mode_q;
  assign fe_e5_mode = fe_mode_q;

  // sample path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      path_open_q <= 1'b0;
    end else if (fe_configured) begin
      path_open_q <= 1'b1;
    end
  end

  assign l1_group.valid = l1_r_valid && path_open_q;
  assign l1_group.group = l1_r_group;
  assign l1_r_ready = path_open_q ? l1_group.ready : 1'b1;
  assign e5_group.valid = e5_r_valid && path_open_q;
  assign e5_group.group = e5_r_group;
  assign e5_r_ready = path_open_q ? e5_group.ready : 1'b1;

endmodule
