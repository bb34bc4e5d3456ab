module rb_acq_delay
  import rb_acq_pkg::*;
#(
    parameter int unsigned SPAN = 4096
) (
    input  logic                       clk,
    input  logic                       advance,
    // verilator lint_off UNUSEDSIGNAL
    // unused by flop lines
    input  logic  [$clog2(SPAN*2)-1:0] pos,
    // verilator lint_on UNUSEDSIGNAL
    input  cplx_t                      in_data,
    output cplx_t                      out_data
);

  localparam int unsigned WordSamples = delay_word_samples(SPAN);

  if (WordSamples == 1) begin : g_flops
    cplx_t line_q[SPAN];

    always_ff @(posedge clk) begin
      if (advance) begin
        line_q[0] <= in_data;
        for (int index = 1; index < SPAN; index++) line_q[index] <= line_q[index-1];
      end
    end

    assign out_data = line_q[SPAN-1];

  end else begin : g_ram
    // one word of WordSamples samples is written and one read per WordSamples
    // steps, in different steps, so a single-port macro keeps up; the word read
    // in the next-to-last phase of a group is the one the next group replays,
    // and it is read before that slot is written again
    localparam int unsigned Words = SPAN / WordSamples;
    localparam int unsigned WordW = WordSamples * $bits(cplx_t);
    localparam int unsigned PhaseW = $clog2(WordSamples);
    localparam int unsigned SlotW = $clog2(Words);

    logic [PhaseW-1:0] phase;
    logic [SlotW-1:0] slot;
    logic write_step;
    logic read_step;
    logic [SlotW-1:0] ram_addr;
    logic [WordW-1:0] ram_wdata;
    logic [WordW-1:0] ram_rdata;
    cplx_t gather_q[WordSamples-1];
    cplx_t replay_q[WordSamples];

    assign phase = pos[PhaseW-1:0];
    assign slot = pos[PhaseW+:SlotW];
    assign write_step = advance && phase == PhaseW'(WordSamples - 1);
    assign read_step = advance && phase == PhaseW'(WordSamples - 2);
    assign ram_addr = write_step ? slot : slot + SlotW'(1);

    // gather the input word
    always_ff @(posedge clk) begin
      if (advance && !write_step) gather_q[phase] <= in_data;
    end

    always_comb begin
      for (int index = 0; index < int'(WordSamples) - 1; index++) begin
        ram_wdata[index*$bits(cplx_t)+:$bits(cplx_t)] = gather_q[index];
      end
      ram_wdata[(WordSamples-1)*$bits(cplx_t)+:$bits(cplx_t)] = in_data;
    end

    rb_ram_sp #(
        .DEPTH(Words),
        .WIDTH(WordW)
    ) u_ram (
        .clk  (clk),
        .en   (write_step || read_step),
        .we   (write_step),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata)
    );

    // replay of the earlier word
    always_ff @(posedge clk) begin
      if (write_step) begin
        for (int index = 0; index < int'(WordSamples); index++) begin
          replay_q[index] <= ram_rdata[index*$bits(cplx_t)+:$bits(cplx_t)];
        end
      end
    end

    assign out_data = replay_q[phase];
  end

endmodule
