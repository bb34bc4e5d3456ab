module rb_ring_writer
  import rb_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   l1_valid,
    input group_t l1_group,
    input logic   e5_valid,
    input group_t e5_group,

    output logic [N_BANDS-1:0]                  write_valid,
    output logic [N_BANDS-1:0]                  write_odd,
    output logic [N_BANDS-1:0][RING_ADDR_W-2:0] write_addr,
    output logic [N_BANDS-1:0][RING_WORD_W-1:0] write_data,

    output logic     [N_STREAMS-1:0][WPOS_W-1:0] words,
    output logic     [N_STREAMS-1:0][WPOS_W-1:0] low,
    output logic     [N_STREAMS-1:0][TICK_W-1:0] origin,
    output logic     [N_STREAMS-1:0]             running,
    output logic     [  N_BANDS-1:0]             restart,
    output e5_mode_t                             e5_mode
);

  localparam int unsigned Slots = 3;
  localparam int unsigned GroupsPerWord = RING_WORD_W / GROUP_W;
  localparam int unsigned GroupIndexWidth = $clog2(GroupsPerWord);

  logic [N_BANDS-1:0] group_valid;
  group_t group_in[N_BANDS];
  stream_t group_stream[N_BANDS];
  logic [N_BANDS-1:0] group_start;
  logic e5_switch;
  e5_mode_t e5_new_mode;
  logic [N_BANDS-1:0] word_done;

  logic [RING_WORD_W-1:0] slot_data_q[Slots];
  logic [GroupIndexWidth-1:0] slot_index_q[Slots];

  logic [N_BANDS-1:0] write_valid_q;
  stream_t write_stream_q[N_BANDS];
  logic [RING_ADDR_W-1:0] write_word_q[N_BANDS];
  logic [RING_WORD_W-1:0] write_data_q[N_BANDS];

  logic [N_STREAMS-1:0][WPOS_W-1:0] words_q;
  logic [N_STREAMS-1:0][WPOS_W-1:0] low_q;
  logic [N_STREAMS-1:0][TICK_W-1:0] origin_q;
  logic [N_STREAMS-1:0] running_q;
  logic [N_BANDS-1:0] restart_q;
  e5_mode_t e5_mode_q;

  function automatic int unsigned slot_of(stream_t stream);
    unique case (stream)
      STREAM_L1:  return 0;
      STREAM_E5U: return 2;
      default:    return 1;
    endcase
  endfunction

  function automatic band_t band_of(stream_t stream);
    return stream == STREAM_L1 ? BAND_L1 : BAND_E5;
  endfunction

  function automatic e5_mode_t mode_of(stream_t stream);
    return (stream == STREAM_E5L || stream == STREAM_E5U) ? E5_SIDEBAND : E5_FULL_BAND;
  endfunction

  // stream ring word
  function automatic logic [RING_ADDR_W-1:0] ring_word(stream_t stream,
                                                       logic [RING_ADDR_W-1:0] wpos);
    unique case (stream)
      STREAM_E5L: return {1'b0, wpos[RING_ADDR_W-2:0]};
      STREAM_E5U: return {1'b1, wpos[RING_ADDR_W-2:0]};
      default:    return wpos[RING_ADDR_W-1:0];
    endcase
  endfunction

  // the ring holds D words of the stream once W has reached D
  function automatic logic ring_full(stream_t stream, logic [WPOS_W-1:RING_ADDR_W-1] count);
    if (mode_of(stream) == E5_SIDEBAND) return |count;
    return |count[WPOS_W-1:RING_ADDR_W];
  endfunction

  // incoming groups
  assign group_valid = {e5_valid, l1_valid};
  assign group_in[BAND_L1] = l1_group;
  assign group_in[BAND_E5] = e5_group;
  assign group_stream[BAND_L1] = STREAM_L1;
  assign group_stream[BAND_E5] = e5_group.stream == STREAM_L1 ? STREAM_E5 : e5_group.stream;

  always_comb begin
    for (int band = 0; band < int'(N_BANDS); band++) begin
      group_start[band] = group_valid[band] &&
          (group_in[band].restart || !running_q[group_stream[band]]);
      word_done[band] = group_valid[band] && !group_start[band] &&
          slot_index_q[slot_of(group_stream[band])] == GroupIndexWidth'(GroupsPerWord - 1);
    end
  end

  assign e5_new_mode = mode_of(group_stream[BAND_E5]);
  assign e5_switch   = group_valid[BAND_E5] && e5_new_mode != e5_mode_q;

  // word assembly
  always_ff @(posedge clk) begin
    for (int band = 0; band < int'(N_BANDS); band++) begin
      if (group_valid[band]) begin
        if (group_start[band]) begin
          slot_data_q[slot_of(group_stream[band])][GROUP_W-1:0] <= group_in[band].samples;
        end else begin
          slot_data_q[slot_of(group_stream[band])][GROUP_W*slot_index_q[slot_of(group_stream[band])]
                                                   +:GROUP_W] <= group_in[band].samples;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < int'(Slots); slot++) slot_index_q[slot] <= '0;
    end else begin
      for (int band = 0; band < int'(N_BANDS); band++) begin
        if (group_start[band]) begin
          slot_index_q[slot_of(group_stream[band])] <= GroupIndexWidth'(1);
        end else if (group_valid[band]) begin
          slot_index_q[slot_of(group_stream[band])] <= slot_index_q[slot_of(group_stream[band])] +
              GroupIndexWidth'(1);
        end
      end
    end
  end

  // write registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= '0;
    end else begin
      write_valid_q <= word_done;
    end
  end

  always_ff @(posedge clk) begin
    for (int band = 0; band < int'(N_BANDS); band++) begin
      if (word_done[band]) begin
        write_stream_q[band] <= group_stream[band];
        write_word_q[band] <= ring_word(
            group_stream[band], words_q[group_stream[band]][RING_ADDR_W-1:0]
        );
        write_data_q[band] <= {
          group_in[band].samples, slot_data_q[slot_of(group_stream[band])][RING_WORD_W-GROUP_W-1:0]
        };
      end
    end
  end

  always_comb begin
    for (int band = 0; band < int'(N_BANDS); band++) begin
      write_valid[band] = write_valid_q[band];
      write_odd[band]   = write_word_q[band][0];
      write_addr[band]  = write_word_q[band][RING_ADDR_W-1:1];
      write_data[band]  = write_data_q[band];
    end
  end

  // stream counts, where a start or a stop wins over a write of the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_q   <= '0;
      low_q     <= '0;
      origin_q  <= '0;
      running_q <= '0;
    end else begin
      for (int band = 0; band < int'(N_BANDS); band++) begin
        if (write_valid_q[band]) begin
          words_q[write_stream_q[band]] <= words_q[write_stream_q[band]] + WPOS_W'(1);
          if (ring_full(
                  write_stream_q[band], words_q[write_stream_q[band]][WPOS_W-1:RING_ADDR_W-1]
              )) begin
            low_q[write_stream_q[band]] <= low_q[write_stream_q[band]] + WPOS_W'(1);
          end
        end
      end

      if (e5_switch) begin
        for (int stream = 0; stream < int'(N_STREAMS); stream++) begin
          if (band_of(
                  stream_t'(stream)
              ) == BAND_E5 && mode_of(
                  stream_t'(stream)
              ) != e5_new_mode) begin
            words_q[stream]   <= '0;
            low_q[stream]     <= '0;
            running_q[stream] <= 1'b0;
          end
        end
      end

      for (int band = 0; band < int'(N_BANDS); band++) begin
        if (group_start[band]) begin
          words_q[group_stream[band]]   <= '0;
          low_q[group_stream[band]]     <= '0;
          origin_q[group_stream[band]]  <= group_in[band].tick;
          running_q[group_stream[band]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_q <= '0;
      e5_mode_q <= E5_FULL_BAND;
    end else begin
      restart_q <= group_start;
      if (e5_switch) e5_mode_q <= e5_new_mode;
    end
  end

  assign words = words_q;
  assign low = low_q;
  assign origin = origin_q;
  assign running = running_q;
  assign restart = restart_q;
  assign e5_mode = e5_mode_q;

endmodule
