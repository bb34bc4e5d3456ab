// symbol link items checked against the model, and the synchronization unit's events of one
// watched channel for timing a restart against its window search
package tb_sym_pkg;
  import rb_pkg::*;

  localparam int unsigned Channels = 128;
  localparam int unsigned MaxItems = 8192;

  sym_item_t expected[MaxItems];
  logic [7:0] expected_flags[MaxItems];
  int unsigned pending[Channels][$];
  bit loaded = 1'b0;
  int unsigned received = 0;
  int unsigned errors = 0;

  // watched channel: its first start initialization after the window set, and the engine's
  // reads of its memory
  int watch_ch = -1;
  realtime clear_time;
  int unsigned clear_count = 0;
  realtime read_time[$];

  function automatic string item_text(input sym_item_t item);
    if (item.flush) return $sformatf("flush ch %0d gen %0d", item.ch, item.gen);
    return $sformatf(
        "symbol ch %0d gen %0d lobe %0d sec_idx %0d index %0d value %0d polarity %0d",
        item.ch,
        item.gen,
        item.lobe,
        item.sec_idx,
        item.index,
        item.value,
        item.polarity
    );
  endfunction

  function automatic void check(input sym_item_t item);
    int unsigned index;
    received++;
    if (!loaded) return;
    forever begin
      if (pending[item.ch].size() == 0) begin
        errors++;
        $error("unexpected link item %s", item_text(item));
        return;
      end
      index = pending[item.ch].pop_front();
      if (expected[index] === item || !expected_flags[index][0]) break;
    end
    if (expected[index] !== item) begin
      errors++;
      $error("link item %s, want %s", item_text(item), item_text(expected[index]));
    end
  endfunction

  // required items not yet seen
  function automatic int unsigned left();
    int unsigned count = 0;
    foreach (pending[channel])
    foreach (pending[channel][position])
    if (!expected_flags[pending[channel][position]][0]) count++;
    return count;
  endfunction

endpackage

module tb_sync_probe
  import rb_pkg::*;
(
    input logic            clk,
    input logic            item_valid,
    input sym_item_t       item,
    input logic            clear,
    input logic [CH_W-1:0] clear_ch,
    input logic            read_valid,
    input logic            read_ready,
    input logic [CH_W-1:0] read_ch
);

  always @(posedge clk) begin
    if (item_valid) tb_sym_pkg::check(item);
    if (clear && int'(clear_ch) == tb_sym_pkg::watch_ch) begin
      if (tb_sym_pkg::clear_count == 0) tb_sym_pkg::clear_time = $realtime;
      tb_sym_pkg::clear_count++;
    end
    if (read_valid && read_ready && int'(read_ch) == tb_sym_pkg::watch_ch)
      tb_sym_pkg::read_time.push_back($realtime);
  end

endmodule

bind rb_sync tb_sync_probe u_sync_probe (
    .clk(clk),
    .item_valid(symbols.valid),
    .item(symbols.item),
    .clear(disc.clear),
    .clear_ch(disc.clear_ch),
    .read_valid(sec_rd.valid),
    .read_ready(sec_rd.ready),
    .read_ch(sec_rd.ch)
);
