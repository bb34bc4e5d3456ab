module rb_intake
  import rb_pkg::*;
  import rb_intake_pkg::*;
(
    input  logic                fe_clk,
    input  logic                fe_rst_n,
    input  logic                l1_valid,
    input  logic [SAMPLE_W-1:0] l1_i,
    input  logic [SAMPLE_W-1:0] l1_q,
    input  logic                e5_valid,
    input  logic [SAMPLE_W-1:0] e5_i,
    input  logic [SAMPLE_W-1:0] e5_q,
    input  logic                e5_sb,
    output logic [  GAIN_W-1:0] agc_l1_gain,
    output logic [  GAIN_W-1:0] agc_e5a_gain,
    output logic [  GAIN_W-1:0] agc_e5b_gain,
    output logic [  TICK_W-1:0] fe_tick,

    input logic core_clk,
    input logic core_rst_n,

    rb_group_if.source l1_group,
    rb_group_if.source e5_group,

    input  e5_mode_t                     cfg_e5_mode,
    input  logic                         cfg_req,
    output e5_mode_t                     fe_e5_mode,
    output logic                         fe_configured,
    output logic     [EVENT_COUNT_W-1:0] l1_drop_count,
    output logic     [EVENT_COUNT_W-1:0] e5_drop_count,

    rb_reg_if.unit reg_bus
);

  localparam int unsigned TagWidth = 4;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned PathsCfgWidth = N_PATHS * $bits(path_cfg_t);
  localparam int unsigned PathsStatusWidth = N_PATHS * $bits(path_status_t);
  localparam int unsigned SendWidth = PathsCfgWidth + TagWidth + 1;
  localparam int unsigned StatusWidth = 1 + TagWidth + 1 + 2 * CountWidth + PathsStatusWidth;
  localparam int unsigned GroupWidth = $bits(group_t);
  localparam int unsigned FifoDepthLog2 = 3;

  logic send_valid;
  logic send_ready;
  logic [TagWidth-1:0] send_tag;
  e5_mode_t send_mode;
  path_cfg_t [N_PATHS-1:0] core_paths;
  logic cfg_valid;
  logic [SendWidth-1:0] cfg_word;

  logic status_valid;
  logic status_ready;
  logic status_open;
  logic [TagWidth-1:0] status_tag;
  e5_mode_t status_mode;
  logic [CountWidth-1:0] status_l1_drops;
  logic [CountWidth-1:0] status_e5_drops;
  path_status_t [N_PATHS-1:0] status_paths;
  logic status_arrived;
  logic [StatusWidth-1:0] status_word;

  logic l1_w_valid;
  logic l1_w_ready;
  group_t l1_w_group;
  logic e5_w_valid;
  logic e5_w_ready;
  group_t e5_w_group;
  logic l1_r_valid;
  logic l1_r_ready;
  group_t l1_r_group;
  logic e5_r_valid;
  logic e5_r_ready;
  group_t e5_r_group;

  // front-end side
  rb_intake_fe #(
      .TAG_W  (TagWidth),
      .COUNT_W(CountWidth)
  ) u_fe (
      .clk            (fe_clk),
      .rst_n          (fe_rst_n),
      .l1_valid       (l1_valid),
      .l1_i           (l1_i),
      .l1_q           (l1_q),
      .e5_valid       (e5_valid),
      .e5_i           (e5_i),
      .e5_q           (e5_q),
      .e5_sb          (e5_sb),
      .tick           (fe_tick),
      .agc_l1_gain    (agc_l1_gain),
      .agc_e5a_gain   (agc_e5a_gain),
      .agc_e5b_gain   (agc_e5b_gain),
      .cfg_valid      (cfg_valid),
      .cfg_tag        (cfg_word[TagWidth:1]),
      .cfg_mode       (e5_mode_t'(cfg_word[0])),
      .cfg_paths      (cfg_word[SendWidth-1-:PathsCfgWidth]),
      .status_valid   (status_valid),
      .status_ready   (status_ready),
      .status_open    (status_open),
      .status_tag     (status_tag),
      .status_mode    (status_mode),
      .status_l1_drops(status_l1_drops),
      .status_e5_drops(status_e5_drops),
      .status_paths   (status_paths),
      .l1_w_valid     (l1_w_valid),
      .l1_w_ready     (l1_w_ready),
      .l1_w_group     (l1_w_group),
      .e5_w_valid     (e5_w_valid),
      .e5_w_ready     (e5_w_ready),
      .e5_w_group     (e5_w_group)
  );

  // crossings
  rb_hs_cross #(
      .WIDTH(SendWidth)
  ) u_send_cross (
      .sclk   (core_clk),
      .srst_n (core_rst_n),
      .s_valid(send_valid),
      .s_ready(send_ready),
      .s_data ({core_paths, send_tag, send_mode}),
      .dclk   (fe_clk),
      .drst_n (fe_rst_n),
      .d_valid(cfg_valid),
      .d_data (cfg_word)
  );

  rb_hs_cross #(
      .WIDTH(StatusWidth)
  ) u_status_cross (
      .sclk(fe_clk),
      .srst_n(fe_rst_n),
      .s_valid(status_valid),
      .s_ready(status_ready),
      .s_data({
        status_paths, status_open, status_tag, status_mode, status_l1_drops, status_e5_drops
      }),
      .dclk(core_clk),
      .drst_n(core_rst_n),
      .d_valid(status_arrived),
      .d_data(status_word)
  );

  rb_afifo #(
      .WIDTH     (GroupWidth),
      .DEPTH_LOG2(FifoDepthLog2)
  ) u_l1_fifo (
      .wclk   (fe_clk),
      .wrst_n (fe_rst_n),
      .w_valid(l1_w_valid),
      .w_ready(l1_w_ready),
      .w_data (l1_w_group),
      .rclk   (core_clk),
      .rrst_n (core_rst_n),
      .r_valid(l1_r_valid),
      .r_ready(l1_r_ready),
      .r_data (l1_r_group)
  );

  rb_afifo #(
      .WIDTH     (GroupWidth),
      .DEPTH_LOG2(FifoDepthLog2)
  ) u_e5_fifo (
      .wclk   (fe_clk),
      .wrst_n (fe_rst_n),
      .w_valid(e5_w_valid),
      .w_ready(e5_w_ready),
      .w_data (e5_w_group),
      .rclk   (core_clk),
      .rrst_n (core_rst_n),
      .r_valid(e5_r_valid),
      .r_ready(e5_r_ready),
      .r_data (e5_r_group)
  );

  // core side
  rb_intake_core #(
      .TAG_W  (TagWidth),
      .COUNT_W(CountWidth)
  ) u_core (
      .clk            (core_clk),
      .rst_n          (core_rst_n),
      .cfg_e5_mode    (cfg_e5_mode),
      .cfg_req        (cfg_req),
      .send_valid     (send_valid),
      .send_ready     (send_ready),
      .send_tag       (send_tag),
      .send_mode      (send_mode),
      .status_valid   (status_arrived),
      .status_open    (status_word[2*CountWidth+1+TagWidth]),
      .status_tag     (status_word[2*CountWidth+1+:TagWidth]),
      .status_mode    (e5_mode_t'(status_word[2*CountWidth])),
      .status_l1_drops(status_word[2*CountWidth-1-:CountWidth]),
      .status_e5_drops(status_word[CountWidth-1:0]),
      .l1_r_valid     (l1_r_valid),
      .l1_r_ready     (l1_r_ready),
      .l1_r_group     (l1_r_group),
      .e5_r_valid     (e5_r_valid),
      .e5_r_ready     (e5_r_ready),
      .e5_r_group     (e5_r_group),
      .l1_group       (l1_group),
      .e5_group       (e5_group),
      .fe_e5_mode     (fe_e5_mode),
      .fe_configured  (fe_configured),
      .l1_drop_count  (l1_drop_count),
      .e5_drop_count  (e5_drop_count)
  );

  // conditioning registers and status copy
  rb_intake_regs u_regs (
      .clk         (core_clk),
      .rst_n       (core_rst_n),
      .reg_bus     (reg_bus),
      .cfg         (core_paths),
      .status_valid(status_arrived),
      .status      (status_word[StatusWidth-1-:PathsStatusWidth])
  );

endmodule
