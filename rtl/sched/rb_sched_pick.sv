module rb_sched_pick
  import rb_pkg::*;
#(
    parameter int unsigned CHANNELS = 80,
    parameter int unsigned KEY_W = 32
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [CHANNELS-1:0] eligible,
    input  logic [   KEY_W-1:0] key      [CHANNELS],
    output logic                win_valid,
    output logic [    CH_W-1:0] win_ch
);

  localparam int unsigned Levels = CHANNELS > 1 ? $clog2(CHANNELS) : 1;
  localparam int unsigned Leaves = 1 << Levels;

  // heap order: node n has children 2n and 2n+1, leaves from Leaves on
  logic             node_valid[1:2*Leaves-1];
  logic [KEY_W-1:0] node_key  [1:2*Leaves-1];
  logic [ CH_W-1:0] node_ch   [  1:Leaves-1];

  // leaves
  for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
    if (leaf < CHANNELS) begin : g_used
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          node_valid[Leaves+leaf] <= 1'b0;
        end else begin
          node_valid[Leaves+leaf] <= eligible[leaf];
        end
        node_key[Leaves+leaf] <= key[leaf];
      end
    end else begin : g_pad
      always_ff @(posedge clk) begin
        node_valid[Leaves+leaf] <= 1'b0;
        node_key[Leaves+leaf]   <= '0;
      end
    end
  end

  // one comparison level per cycle; on equal keys the left, lower-numbered side wins
  for (genvar node = 1; node < Leaves; node++) begin : g_node
    logic [KEY_W-1:0] difference;
    logic             right_earlier;
    logic             take_right;
    logic [ CH_W-1:0] left_ch;
    logic [ CH_W-1:0] right_ch;

    if (2 * node >= Leaves) begin : g_above_leaves
      assign left_ch  = CH_W'(2 * node - Leaves);
      assign right_ch = CH_W'(2 * node + 1 - Leaves);
    end else begin : g_above_nodes
      assign left_ch  = node_ch[2*node];
      assign right_ch = node_ch[2*node+1];
    end

    assign difference = node_key[2*node+1] - node_key[2*node];
    assign right_earlier = difference[KEY_W-1];
    assign take_right = node_valid[2*node+1] && (!node_valid[2*node] || right_earlier);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        node_valid[node] <= 1'b0;
      end else begin
        node_valid[node] <= node_valid[2*node] || node_valid[2*node+1];
      end
      node_key[node] <= take_right ? node_key[2*node+1] : node_key[2*node];
      node_ch[node]  <= take_right ? right_ch : left_ch;
    end
  end

  assign win_valid = node_valid[1];
  assign win_ch    = node_ch[1];

endmodule
