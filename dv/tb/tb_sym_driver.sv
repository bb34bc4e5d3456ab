module tb_sym_driver
  import rb_pkg::*;
#(
    parameter int unsigned MaxItems = 131072
) (
    input  logic      clk,
    output logic      valid,
    output sym_item_t item
);

  // entry bits 127:96 hold the idle cycles before the item, bits 88:0 the item
  logic [127:0] entries[MaxItems];
  longint unsigned sent_cycle[MaxItems];
  int unsigned count = 0;
  int unsigned next = 0;
  longint unsigned cycle = 0;

  initial begin
    valid = 1'b0;
    item  = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic load(input string dir);
    int handle;
    int found;
    handle = $fopen({dir, "/dec_items.txt"}, "r");
    if (handle == 0) return;
    found = $fscanf(handle, "%d", count);
    $fclose(handle);
    if (found != 1 || count > MaxItems) $fatal(1, "link driver: unreadable dec_items.txt");
    if (count != 0) $readmemh({dir, "/dec_items.hex"}, entries);
  endtask

  // items from `next` up to, not including, `last`
  task automatic send(input int unsigned last);
    if (last > count) $fatal(1, "link driver: item %0d past the %0d of the case", last, count);
    while (next < last) begin
      repeat (int'(entries[next][127:96])) @(posedge clk);
      valid <= 1'b1;
      item  <= sym_item_t'(entries[next][$bits(sym_item_t)-1:0]);
      @(posedge clk);
      sent_cycle[next] = cycle;
      valid <= 1'b0;
      next++;
    end
  endtask

endmodule
