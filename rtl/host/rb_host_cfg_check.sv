module rb_host_cfg_check
  import rb_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // lane half only
    input  chan_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      l1_channel,
    output cfg_err_t  error
);

  localparam int unsigned SecSumW = SEC_LEN_W + 1;
  localparam int unsigned SymLenMax = 1 << SYM_LEN_W;

  // bit n - 1 of entry d - 1 is set when d divides n, for d and n from 1 to 32
  typedef logic [SymLenMax-1:0][SymLenMax-1:0] divides_table_t;

  function automatic divides_table_t divides_table();
    divides_table_t result;
    for (int divisor = 1; divisor <= SymLenMax; divisor++) begin
      for (int length = 1; length <= SymLenMax; length++) begin
        result[divisor-1][length-1] = length % divisor == 0;
      end
    end
    return result;
  endfunction

  localparam divides_table_t Divides = divides_table();

  // a symbol length of 0 stands for 32, which the index wrap gives
  function automatic logic divides_symbol(input logic [EPOCH_W-1:0] int_len,
                                          input logic [SYM_LEN_W-1:0] length);
    logic [SYM_LEN_W-1:0] divisor_index;
    logic [SYM_LEN_W-1:0] length_index;
    divisor_index = SYM_LEN_W'(int_len - 1'b1);
    length_index  = length - 1'b1;
    if (int_len == '0 || int_len > EPOCH_W'(SymLenMax)) return 1'b0;
    return Divides[divisor_index][length_index];
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  lane_cfg_t lane_cfg;
  // verilator lint_on UNUSEDSIGNAL
  sec_cfg_t [N_CODES-1:0] sec;
  logic [N_CODES-1:0] sec_fail;
  // verilator lint_off UNUSEDSIGNAL
  // the output and search flags need no check
  sym_cfg_t sym;
  // verilator lint_on UNUSEDSIGNAL
  logic mode_known;
  logic len0_whole;
  logic len1_whole;
  logic sync_fail;

  assign lane_cfg = cfg.lane;
  assign sec = lane_cfg.sec;
  assign sym = lane_cfg.sym;

  always_comb begin
    for (int index = 0; index < N_CODES; index++) begin
      sec_fail[index] = (SecSumW'(sec[index].base) + SecSumW'(sec[index].len)) > SecSumW'(SEC_BITS);
    end
  end

  // symbol lengths in whole integrations, the second length only for a second stream
  assign mode_known = sym.mode inside {SYM_OFF, SYM_HISTOGRAM, SYM_SECONDARY};
  assign len0_whole = divides_symbol(lane_cfg.int_len, sym.len0);
  assign len1_whole = divides_symbol(lane_cfg.int_len, sym.len1);
  assign sync_fail = !mode_known || (sym.mode != SYM_OFF && !len0_whole) ||
      (lane_cfg.split && sym.lobes && sym.mode == SYM_SECONDARY && !len1_whole);

  // individual checks
  logic code_len_fail_q;
  logic tap_fail_q;
  logic altboc_fail_q;
  logic int_len_fail_q;
  logic sec_fail_q;
  logic sym_fail_q;
  logic stream_fail_q;
  logic sync_fail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_len_fail_q <= 1'b0;
      tap_fail_q <= 1'b0;
      altboc_fail_q <= 1'b0;
      int_len_fail_q <= 1'b0;
      sec_fail_q <= 1'b0;
      sym_fail_q <= 1'b0;
      stream_fail_q <= 1'b0;
      sync_fail_q <= 1'b0;
    end else begin
      code_len_fail_q <= lane_cfg.code_len < CHIP_IDX_W'(MIN_CODE_LEN);
      tap_fail_q <= lane_cfg.el_off > TAP_OFF_W'(TAP_OFF_MAX) ||
          lane_cfg.vel_off > TAP_OFF_W'(TAP_OFF_MAX) || lane_cfg.vel_off < lane_cfg.el_off;
      altboc_fail_q <= lane_cfg.altboc && lane_cfg.el_off > TAP_OFF_W'(ALTBOC_EL_OFF_MAX);
      int_len_fail_q <= lane_cfg.int_len == '0;
      sec_fail_q <= |sec_fail;
      sym_fail_q <= lane_cfg.sym_per_chip == '0 || (lane_cfg.split && lane_cfg.lobe_ratio == '0);
      stream_fail_q <= l1_channel && (lane_cfg.sideband_sel || lane_cfg.altboc);
      sync_fail_q <= sync_fail;
    end
  end

  // lowest failing code
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error <= CFG_OK;
    end else if (code_len_fail_q) begin
      error <= CFG_ERR_CODE_LEN;
    end else if (tap_fail_q) begin
      error <= CFG_ERR_TAP_OFF;
    end else if (altboc_fail_q) begin
      error <= CFG_ERR_ALTBOC_EL;
    end else if (int_len_fail_q) begin
      error <= CFG_ERR_INT_LEN;
    end else if (sec_fail_q) begin
      error <= CFG_ERR_SEC;
    end else if (sym_fail_q) begin
      error <= CFG_ERR_SYM;
    end else if (stream_fail_q) begin
      error <= CFG_ERR_STREAM;
    end else if (sync_fail_q) begin
      error <= CFG_ERR_SYNC;
    end else begin
      error <= CFG_OK;
    end
  end

endmodule
