module rb_host_stage
  import rb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // memory window write
    input logic               write,
    input mem_target_t        target,
    input logic        [11:0] word_addr,
    input logic        [ 2:0] word_index,
    input logic        [31:0] data,
    input logic        [ 3:0] write_strobe,

    rb_mem_wr_if.host mem_wr
);

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] byte_strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = byte_strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  logic [7:0][31:0] stage_q;
  mem_target_t stage_target_q;
  logic [11:0] stage_addr_q;
  logic mem_valid_q;

  // a write to another word first clears the staged words; word 7 sends the whole word, and
  // the staging register clears once the code unit has taken it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= '0;
      stage_target_q <= MEM_CODE_RAM;
      stage_addr_q <= '0;
      mem_valid_q <= 1'b0;
    end else if (mem_valid_q) begin
      if (mem_wr.ready) begin
        mem_valid_q <= 1'b0;
        stage_q <= '0;
      end
    end else if (write) begin
      if (stage_target_q != target || stage_addr_q != word_addr) begin
        stage_q <= '0;
        stage_q[word_index] <= merge_bytes(32'h0, data, write_strobe);
      end else begin
        stage_q[word_index] <= merge_bytes(stage_q[word_index], data, write_strobe);
      end
      stage_target_q <= target;
      stage_addr_q   <= word_addr;
      if (word_index == 3'd7) mem_valid_q <= 1'b1;
    end
  end

  assign mem_wr.valid  = mem_valid_q;
  assign mem_wr.target = stage_target_q;
  assign mem_wr.addr   = stage_addr_q;
  assign mem_wr.data   = stage_q;

endmodule
