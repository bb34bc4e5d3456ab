module rb_host_stage
  import rb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // memory window write
    input logic                            write,
    input mem_target_t                     target,
    input logic        [WINDOW_ADDR_W-1:0] word_addr,
    input logic        [WINDOW_WORD_W-1:0] word_index,
    input logic        [   REG_DATA_W-1:0] data,
    input logic        [   REG_STRB_W-1:0] write_strobe,

    rb_mem_wr_if.host mem_wr
);

  function automatic logic [REG_DATA_W-1:0] merge_bytes(logic [REG_DATA_W-1:0] old_value,
                                                        logic [REG_DATA_W-1:0] new_value,
                                                        logic [REG_STRB_W-1:0] byte_strobe);
    logic [REG_DATA_W-1:0] result;
    for (int lane = 0; lane < REG_STRB_W; lane++) begin
      result[BYTE_W*lane+:BYTE_W] = byte_strobe[lane] ? new_value[BYTE_W*lane+:BYTE_W] :
          old_value[BYTE_W*lane+:BYTE_W];
    end
    return result;
  endfunction

  logic [WINDOW_WORDS-1:0][REG_DATA_W-1:0] stage_q;
  mem_target_t stage_target_q;
  logic [WINDOW_ADDR_W-1:0] stage_addr_q;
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
        stage_q[word_index] <= merge_bytes('0, data, write_strobe);
      end else begin
        stage_q[word_index] <= merge_bytes(stage_q[word_index], data, write_strobe);
      end
      stage_target_q <= target;
      stage_addr_q   <= word_addr;
      if (word_index == WINDOW_WORD_W'(WINDOW_WORDS - 1)) mem_valid_q <= 1'b1;
    end
  end

  assign mem_wr.valid  = mem_valid_q;
  assign mem_wr.target = stage_target_q;
  assign mem_wr.addr   = stage_addr_q;
  assign mem_wr.data   = stage_q;

endmodule
