module rb_sched_pick_formal
  import rb_pkg::*;
#(
    parameter int unsigned CHANNELS = 80,
    parameter int unsigned KEY_W = TICK_LO_W
) (
    input logic                clk,
    input logic                rst_n,
    input logic [CHANNELS-1:0] eligible,
    input logic [   KEY_W-1:0] key     [CHANNELS],

    // origin of the key window
    input logic [KEY_W-1:0] base
);

  localparam int unsigned Levels = CHANNELS > 1 ? $clog2(CHANNELS) : 1;
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned Delay = Levels + 1;
  localparam logic [KEY_W-1:0] Window = KEY_W'(1) << (KEY_W - 2);

  logic            win_valid;
  logic [CH_W-1:0] win_ch;

  rb_sched_pick #(
      .CHANNELS(CHANNELS),
      .KEY_W   (KEY_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .eligible (eligible),
      .key      (key),
      .win_valid(win_valid),
      .win_ch   (win_ch)
  );

  // the tagged channel, any value held from the start, and a reset in the first cycle
  logic [CH_W-1:0] tag;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    tag <= tag;
    started_q <= 1'b1;
  end

  always_comb begin
    assume (tag < CH_W'(CHANNELS));
    if (!started_q) assume (!rst_n);
  end

  // the keys in flight are within a quarter of the key range from the window origin, as the
  // two's-complement comparison needs
  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (eligible[ch]) assume (key[ch] - base < Window);
    end
  end

  // history of the tagged channel and of the window origin, one entry per stage
  logic             seen_q    [1:Delay];
  logic [KEY_W-1:0] seen_key_q[1:Delay];
  logic [KEY_W-1:0] base_q    [1:Delay];

  always_ff @(posedge clk) begin
    seen_q[1] <= rst_n && eligible[tag];
    seen_key_q[1] <= key[tag];
    base_q[1] <= base;
    for (int stage = 2; stage <= Delay; stage++) begin
      seen_q[stage] <= rst_n && seen_q[stage-1];
      seen_key_q[stage] <= seen_key_q[stage-1];
      base_q[stage] <= base_q[stage-1];
    end
  end

  // stage invariants, leaves first; node n at depth level holds the winner of its subtree
  // as the leaves stood Levels - level + 1 cycles earlier
  for (genvar node = 1; node < 2 * Leaves; node++) begin : g_node
    localparam int unsigned Level = $clog2(node + 1) - 1;
    localparam int unsigned Span = Leaves >> Level;
    localparam int unsigned First = node * Span - Leaves;
    localparam int unsigned Age = Levels - Level + 1;

    logic             valid;
    logic [KEY_W-1:0] key_value;
    logic [ CH_W-1:0] ch;
    logic             holds_tag;
    logic             in_subtree;
    logic             in_window;
    logic             tag_kept;
    logic             tag_first;
    logic             ok;

    assign valid = dut.node_valid[node];
    assign key_value = dut.node_key[node];
    if (node < Leaves) begin : g_inner
      assign ch = dut.node_ch[node];
    end else begin : g_leaf
      assign ch = CH_W'(node - Leaves);
    end
    assign holds_tag = int'(tag) >= First && int'(tag) < First + Span;

    // a winner is a real channel of the subtree, eligible then, with its key of then, and the
    // tagged channel, if eligible then, is no earlier than the winner
    assign in_subtree = int'(ch) >= First && int'(ch) < First + Span && int'(ch) < CHANNELS;
    assign in_window = key_value - base_q[Age] < Window;
    assign tag_kept = ch != tag || (seen_q[Age] && key_value == seen_key_q[Age]);
    assign tag_first = !holds_tag || !seen_q[Age] ||
        (valid && key_value - base_q[Age] <= seen_key_q[Age] - base_q[Age]);
    assign ok = (!valid || (in_subtree && in_window && tag_kept)) && tag_first;

`ifdef LEVELS
    // levels 0 to LEVELS - 1 alone; the invariants of levels 1 to LEVELS are assumed for the
    // previous cycle only, so that no invariant rests on itself
    if (Level < `LEVELS) begin : g_proved
      always_comb if (started_q) assert (ok);
    end
    if (Level >= 1 && Level <= `LEVELS) begin : g_assumed
      logic ok_q;
      always_ff @(posedge clk) ok_q <= !started_q || ok;
      always_comb assume (ok_q);
    end
`else
    always_comb if (started_q) assert (ok);
`endif
  end

  // the root answers
  always_ff @(posedge clk) begin
    cover (started_q && win_valid && win_ch == tag && tag == CH_W'(CHANNELS - 1));
  end

endmodule
