module tb_sample_bfm #(
    parameter int unsigned MaxSamples = 1 << 20
) (
    input  logic       fe_clk,
    output logic       l1_valid,
    output logic [3:0] l1_i,
    output logic [3:0] l1_q,
    output logic       e5_valid,
    output logic [3:0] e5_i,
    output logic [3:0] e5_q,
    output logic       e5_sb
);

  // one byte a sample, Q in the high nibble
  logic [7:0] l1_mem[MaxSamples];
  logic [7:0] e5_mem[MaxSamples];
  logic [7:0] e5l_mem[MaxSamples];
  logic [7:0] e5u_mem[MaxSamples];

  int unsigned l1_count = 0;
  int unsigned e5_count = 0;
  int unsigned e5l_count = 0;
  int unsigned e5u_count = 0;

  // file positions, which the script can move
  int unsigned l1_sent;
  int unsigned e5_sent;
  int unsigned e5l_sent;
  int unsigned e5u_sent;

  bit l1_on = 1'b0;
  bit e5_on = 1'b0;
  bit e5_sideband = 1'b0;
  bit l1_phase = 1'b0;
  bit sb_phase = 1'b0;

  task automatic load_one(input string path, input string kind);
    int handle;
    handle = $fopen(path, "r");
    if (handle == 0) return;
    $fclose(handle);
    case (kind)
      "l1": $readmemh(path, l1_mem);
      "e5": $readmemh(path, e5_mem);
      "e5l": $readmemh(path, e5l_mem);
      default: $readmemh(path, e5u_mem);
    endcase
  endtask

  task automatic load(input string dir);
    int handle;
    int found;
    handle = $fopen({dir, "/stream_counts.txt"}, "r");
    if (handle == 0) $fatal(1, "sample source: no %s/stream_counts.txt", dir);
    found = $fscanf(handle, "%d %d %d %d", l1_count, e5_count, e5l_count, e5u_count);
    $fclose(handle);
    if (found != 4) $fatal(1, "sample source: unreadable stream_counts.txt");
    if (l1_count > MaxSamples || e5_count > MaxSamples || e5l_count > MaxSamples ||
        e5u_count > MaxSamples)
      $fatal(1, "sample source: a stream is longer than %0d samples", MaxSamples);
    if (l1_count != 0) load_one({dir, "/l1.hex"}, "l1");
    if (e5_count != 0) load_one({dir, "/e5.hex"}, "e5");
    if (e5l_count != 0) load_one({dir, "/e5l.hex"}, "e5l");
    if (e5u_count != 0) load_one({dir, "/e5u.hex"}, "e5u");
  endtask

  initial begin
    l1_valid = 1'b0;
    l1_i = '0;
    l1_q = '0;
    e5_valid = 1'b0;
    e5_i = '0;
    e5_q = '0;
    e5_sb = 1'b0;
  end

  // l1: one sample every second cycle
  always @(posedge fe_clk) begin
    l1_phase <= ~l1_phase;
    if (l1_on && l1_phase && l1_sent < l1_count) begin
      l1_valid <= 1'b1;
      l1_i <= l1_mem[l1_sent][3:0];
      l1_q <= l1_mem[l1_sent][7:4];
      l1_sent <= l1_sent + 1;
    end else begin
      l1_valid <= 1'b0;
      l1_i <= 4'($urandom);
      l1_q <= 4'($urandom);
    end
  end

  // e5: every cycle in full band, the two paths alternating in sideband mode
  always @(posedge fe_clk) begin
    e5_valid <= 1'b0;
    e5_i <= 4'($urandom);
    e5_q <= 4'($urandom);
    e5_sb <= 1'($urandom);
    if (e5_on && !e5_sideband && e5_sent < e5_count) begin
      e5_valid <= 1'b1;
      e5_i <= e5_mem[e5_sent][3:0];
      e5_q <= e5_mem[e5_sent][7:4];
      e5_sent <= e5_sent + 1;
    end else if (e5_on && e5_sideband) begin
      sb_phase <= ~sb_phase;
      if (!sb_phase && e5l_sent < e5l_count) begin
        e5_valid <= 1'b1;
        e5_sb <= 1'b0;
        e5_i <= e5l_mem[e5l_sent][3:0];
        e5_q <= e5l_mem[e5l_sent][7:4];
        e5l_sent <= e5l_sent + 1;
      end else if (sb_phase && e5u_sent < e5u_count) begin
        e5_valid <= 1'b1;
        e5_sb <= 1'b1;
        e5_i <= e5u_mem[e5u_sent][3:0];
        e5_q <= e5u_mem[e5u_sent][7:4];
        e5u_sent <= e5u_sent + 1;
      end
    end
  end

endmodule
