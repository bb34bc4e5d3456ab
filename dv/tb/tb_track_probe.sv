// dump and register-port events seen at the lanes and the loop unit, for timing a host access
// against one channel's discriminator set
package tb_track_pkg;

  localparam int unsigned Channels = 128;

  realtime dump_time[Channels];
  int unsigned dump_count[Channels];
  realtime set_time[Channels];
  int unsigned set_count[Channels];

  // last rise of the loop's register request
  realtime req_time;
  logic [15:0] req_addr;

  // a watched write must be requested in the cycle in which set `watch_index` of
  // channel `watch_ch` is taken
  bit watch = 1'b0;
  int unsigned watch_ch;
  int unsigned watch_index;
  logic [15:0] watch_addr;
  bit hit = 1'b0;
  realtime watch_set_time;

endpackage

module tb_lane_probe
  import rb_pkg::*;
(
    input logic            clk,
    input logic            valid,
    input logic            ready,
    input logic [CH_W-1:0] ch
);

  always @(posedge clk)
    if (valid && ready) begin
      tb_track_pkg::dump_time[ch] = $realtime;
      tb_track_pkg::dump_count[ch]++;
    end

endmodule

module tb_loop_probe
  import rb_pkg::*;
(
    input logic                  clk,
    input logic                  set_valid,
    input logic                  set_ready,
    input logic [      CH_W-1:0] set_ch,
    input logic                  req_valid,
    input logic                  req_write,
    input logic [REG_ADDR_W-1:0] req_addr
);

  logic req_before = 1'b0;

  always @(posedge clk) begin
    if (req_valid && !req_before) begin
      tb_track_pkg::req_time = $realtime;
      tb_track_pkg::req_addr = req_addr;
    end
    req_before <= req_valid;
    if (set_valid && set_ready) begin
      tb_track_pkg::set_time[set_ch] = $realtime;
      if (tb_track_pkg::watch && set_ch == tb_track_pkg::watch_ch &&
          tb_track_pkg::set_count[set_ch] == tb_track_pkg::watch_index) begin
        tb_track_pkg::watch_set_time = $realtime;
        tb_track_pkg::hit = req_valid && req_write && req_addr == tb_track_pkg::watch_addr;
      end
      tb_track_pkg::set_count[set_ch]++;
    end
  end

endmodule

bind rb_lane tb_lane_probe u_track_lane_probe (
    .clk(clk),
    .valid(dump.valid),
    .ready(dump.ready),
    .ch(dump.dump.ch)
);

bind rb_loop tb_loop_probe u_track_loop_probe (
    .clk(clk),
    .set_valid(disc.valid),
    .set_ready(disc.ready),
    .set_ch(disc.disc.ch),
    .req_valid(regs.req_valid),
    .req_write(regs.req_write),
    .req_addr(regs.req_addr)
);
