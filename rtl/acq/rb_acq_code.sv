module rb_acq_code
  import rb_pkg::*;
  import rb_acq_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // own search fields only
    input  acq_cfg_t                                cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    start,
    input  logic                                    abort_req,
           rb_chip_if.lane                          chip,
    output logic                                    running,
    output logic                                    finished,
    input  logic                                    search_en,
    input  logic           [$clog2(CODE_WORDS)-1:0] search_addr,
    output logic           [         CHIP_BEAT-1:0] search_data
);

  // windows of 16 beats start every 15 beats, so each starts on a beat
  // boundary at the chip whose LFSR states the window before captured
  localparam int unsigned WindowBeats = 16;
  localparam int unsigned StepBeats = WindowBeats - 1;
  localparam int unsigned StepChips = StepBeats * CHIP_BEAT;
  localparam int unsigned WordW = $clog2(CODE_WORDS);
  localparam int unsigned ChipBeatLog2 = $clog2(CHIP_BEAT);

  typedef enum logic [1:0] {
    CODE_IDLE    = 2'd0,
    CODE_REQUEST = 2'd1,
    CODE_BEATS   = 2'd2
  } code_state_t;

  code_state_t state_q;
  logic [CHIP_IDX_W-1:0] window_start_q;
  logic [WordW-1:0] beat_word;
  logic [CHIP_BEATS_W-1:0] beats_q;
  lfsr_state_t lfsr_q;
  logic last_window_q;
  logic stop_q;
  logic [CHIP_IDX_W:0] chips_left;
  logic last_window;
  logic [CHIP_BEATS_W-1:0] window_beats;

  assign beat_word = WordW'(window_start_q >> ChipBeatLog2) + WordW'(beats_q);
  assign chips_left = (CHIP_IDX_W + 1)'(cfg.code_len) - (CHIP_IDX_W + 1)'(window_start_q);
  assign last_window = chips_left <= (CHIP_IDX_W + 1)'(WindowBeats * CHIP_BEAT);
  assign window_beats = last_window ?
      CHIP_BEATS_W'((chips_left + (CHIP_IDX_W + 1)'(CHIP_BEAT - 1)) >> ChipBeatLog2) : '0;

  assign chip.req_valid = state_q == CODE_REQUEST;
  assign chip.req_ch = cfg.ch;
  assign chip.req_pilot_slot = cfg.slot;
  assign chip.req_data_slot = cfg.slot;
  assign chip.req_data_en = 1'b0;
  assign chip.req_start = window_start_q;
  assign chip.req_beats = window_beats;
  assign chip.req_pilot_lfsr = lfsr_q;
  assign chip.req_data_lfsr = '0;
  assign chip.req_capture = last_window ? window_start_q : window_start_q + CHIP_IDX_W'(StepChips);
  assign chip.req_pilot_sec_base = '0;
  assign chip.req_pilot_sec_len = '0;
  assign chip.req_pilot_sec_idx = '0;
  assign chip.req_data_sec_base = '0;
  assign chip.req_data_sec_len = '0;
  assign chip.req_data_sec_idx = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CODE_IDLE;
      window_start_q <= '0;
      beats_q <= '0;
      lfsr_q <= '0;
      last_window_q <= 1'b0;
      stop_q <= 1'b0;
    end else begin
      if (abort_req) stop_q <= 1'b1;
      unique case (state_q)
        CODE_IDLE: begin
          if (start) begin
            state_q <= CODE_REQUEST;
            window_start_q <= '0;
            lfsr_q <= '{b: cfg.lfsr_b, a: cfg.lfsr_a};
            stop_q <= 1'b0;
          end
        end
        CODE_REQUEST: begin
          if (chip.req_ready) begin
            state_q <= CODE_BEATS;
            last_window_q <= last_window;
            beats_q <= '0;
          end
        end
        default: begin
          if (chip.beat_valid) beats_q <= beats_q + 1'b1;
          if (chip.beat_valid && chip.beat_last) begin
            lfsr_q <= chip.next_pilot_lfsr;
            window_start_q <= window_start_q + CHIP_IDX_W'(StepChips);
            state_q <= last_window_q || stop_q || abort_req ? CODE_IDLE : CODE_REQUEST;
          end
        end
      endcase
    end
  end

  // the next window rewrites the last beat of this one with the same chips
  always_comb begin
    finished = state_q == CODE_BEATS && chip.beat_valid && chip.beat_last && last_window_q &&
        !stop_q && !abort_req;
  end

  rb_ram_sp #(
      .DEPTH(CODE_WORDS),
      .WIDTH(CHIP_BEAT)
  ) u_chips (
      .clk  (clk),
      .en   (chip.beat_valid || search_en),
      .we   (chip.beat_valid),
      .addr (chip.beat_valid ? beat_word : search_addr),
      .wdata(chip.beat_pilot),
      .rdata(search_data)
  );

  assign running = state_q != CODE_IDLE;

endmodule
