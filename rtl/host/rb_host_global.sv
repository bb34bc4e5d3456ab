module rb_host_global
  import rb_pkg::*;
#(
    parameter int unsigned L1_CHANNELS   = 48,
    parameter int unsigned E5_CHANNELS   = 32,
    parameter int unsigned LANES         = 8,
    parameter int unsigned RECORD_INPUTS = 1,
    parameter int unsigned INDEX_W       = 28
) (
    input logic clk,
    input logic rst_n,

    // an access to the global range, by the byte offset's bits 11:2; a write is performed in
    // the cycle in which write is high, and write_error answers it in the next
    input  logic [ 9:0] global_index,
    input  logic        write,
    input  logic [31:0] data,
    input  logic [ 3:0] write_strobe,
    output logic [31:0] read_data,
    output logic        write_error,
    output logic        e5_refuse,

    // command status and interrupts
    input  logic                 cmd_outstanding,
    input  ctl_op_t              cmd_op,
    input  logic     [ CH_W-1:0] cmd_chan,
    input  cfg_err_t             cmd_error,
    input  logic     [     31:0] refused_count,
    input  logic     [N_IRQ-1:0] irq_raw,
    output logic     [N_IRQ-1:0] irq_enable,
    output logic     [N_IRQ-1:0] irq_clear,

    // global inputs and outputs
    input  logic                                    e5_active,
    input  logic                                    snapshot_active,
    input  logic     [         31:0]                late_count,
    input  logic     [         31:0]                overrun_count,
    input  logic                                    fe_configured,
    input  e5_mode_t                                fe_e5_mode,
    input  logic     [         31:0]                l1_drop_count,
    input  logic     [         31:0]                e5_drop_count,
    input  logic     [N_STREAMS-1:0][ SCOUNT_W-1:0] stream_written,
    input  logic     [N_STREAMS-1:0][   TICK_W-1:0] stream_origin,
    input  logic     [N_STREAMS-1:0]                stream_running,
    output logic                                    enable,
    output e5_mode_t                                e5_mode,
    output logic                                    e5_mode_change,
    output logic     [N_STREAMS-1:0][IF_RATE_W-1:0] if_rate,

    // host ring configuration and status
    output logic      [N_HOST_RINGS-1:0]                 ring_enable,
    output logic      [N_HOST_RINGS-1:0][AXI_ADDR_W-1:0] ring_base,
    output logic      [N_HOST_RINGS-1:0][           4:0] ring_size_log2,
    output logic      [N_HOST_RINGS-1:0][   INDEX_W-1:0] ring_rd_index,
    output logic      [N_HOST_RINGS-1:0]                 ring_cfg_reset,
    output logic      [N_HOST_RINGS-1:0]                 ring_rearm,
    input  logic      [N_HOST_RINGS-1:0][   INDEX_W-1:0] ring_wr_index,
    input  logic      [N_HOST_RINGS-1:0]                 ring_stopped,
    input  axi_resp_t [N_HOST_RINGS-1:0]                 ring_stop_resp,
    input  logic      [N_HOST_RINGS-1:0]                 ring_busy,
    input  logic      [N_HOST_RINGS-1:0][          31:0] ring_drop_count,
    input  logic      [N_HOST_RINGS-1:0][          31:0] ring_record_count
);

  localparam logic [31:0] IdValue = 32'h5242_4753;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [4:0] MinSizeLog2 = 5'd12;

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // each merged word is wider than the field that it updates
  function automatic logic [19:0] merge_base(logic [19:0] old_value, logic [31:0] new_value,
                                             logic [3:0] strobe);
    logic [31:0] merged;
    merged = merge_bytes({old_value, 12'h000}, new_value, strobe);
    return merged[31:12];
  endfunction

  function automatic logic [15:0] merge_half(logic [15:0] old_value, logic [31:0] new_value,
                                             logic [3:0] strobe);
    logic [31:0] merged;
    merged = merge_bytes({16'h0, old_value}, new_value, strobe);
    return merged[15:0];
  endfunction

  function automatic logic [INDEX_W-1:0] merge_index(logic [INDEX_W-1:0] old_value,
                                                     logic [31:0] new_value, logic [3:0] strobe,
                                                     logic [4:0] size_log2);
    logic [31:0] merged;
    merged = merge_bytes({old_value, 4'h0}, new_value, strobe);
    return merged[31:4] & ~({INDEX_W{1'b1}} << (size_log2 - 5'd4));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic enable_q;
  e5_mode_t e5_mode_q;
  logic e5_change_q;
  logic [N_STREAMS-1:0][IF_RATE_W-1:0] if_rate_q;
  logic [N_STREAMS-1:0][31:0] if_rate_lo_q;
  logic [N_IRQ-1:0] irq_enable_q;
  logic [N_HOST_RINGS-1:0] ring_enable_q;
  logic [N_HOST_RINGS-1:0][19:0] ring_base_lo_q;
  logic [N_HOST_RINGS-1:0][7:0] ring_base_hi_q;
  logic [N_HOST_RINGS-1:0][4:0] ring_size_q;
  logic [N_HOST_RINGS-1:0][INDEX_W-1:0] ring_rd_q;
  logic [N_HOST_RINGS-1:0] ring_cfg_reset_q;
  logic [N_HOST_RINGS-1:0] ring_rearm_q;
  logic error_q;
  logic [1:0] ring_sel;
  logic [3:0] ring_reg;

  assign ring_sel = global_index[5:4];
  assign ring_reg = global_index[3:0];

  // read data
  always_comb begin
    read_data = '0;
    if (global_index >= 10'd64) begin
      case (ring_reg)
        4'd0: read_data = {ring_base_lo_q[ring_sel], 12'h000};
        4'd1: read_data = {24'h0, ring_base_hi_q[ring_sel]};
        4'd2: read_data = {27'h0, ring_size_q[ring_sel]};
        4'd3: read_data = {ring_wr_index[ring_sel], 4'h0};
        4'd4: read_data = {ring_rd_q[ring_sel], 4'h0};
        4'd5: read_data = {31'h0, ring_enable_q[ring_sel]};
        4'd6:
        read_data = {28'h0, ring_busy[ring_sel], ring_stop_resp[ring_sel], ring_stopped[ring_sel]};
        4'd7: read_data = ring_drop_count[ring_sel];
        4'd8: read_data = ring_record_count[ring_sel];
        default: read_data = '0;
      endcase
    end else if (global_index >= 10'd48 && global_index <= 10'd63) begin
      case (global_index[1:0])
        2'd0: read_data = stream_written[global_index[3:2]][31:0];
        2'd1:
        read_data = {
          stream_running[global_index[3:2]], 21'h0, stream_written[global_index[3:2]][SCOUNT_W-1:32]
        };
        2'd2: read_data = stream_origin[global_index[3:2]][31:0];
        default: read_data = stream_origin[global_index[3:2]][TICK_W-1:32];
      endcase
    end else if (global_index >= 10'd8 && global_index <= 10'd15) begin
      if (global_index[0]) read_data = {16'h0, if_rate_q[global_index[2:1]][47:32]};
      else read_data = if_rate_q[global_index[2:1]][31:0];
    end else begin
      case (global_index)
        10'd0:   read_data = IdValue;
        10'd1:   read_data = VersionValue;
        10'd2:   read_data = {8'h0, 4'(RECORD_INPUTS), 4'(LANES), 8'(E5_CHANNELS), 8'(L1_CHANNELS)};
        10'd4:   read_data = {31'h0, enable_q};
        10'd5:   read_data = {31'h0, e5_mode_q};
        10'd6:   read_data = {16'h0, cmd_error, 1'b0, cmd_chan, 1'b0, cmd_op, cmd_outstanding};
        10'd16:  read_data = late_count;
        10'd17:  read_data = overrun_count;
        10'd18:  read_data = refused_count;
        10'd19:  read_data = {30'h0, fe_e5_mode, fe_configured};
        10'd20:  read_data = l1_drop_count;
        10'd21:  read_data = e5_drop_count;
        10'd32:  read_data = 32'(irq_raw & irq_enable_q);
        10'd33:  read_data = 32'(irq_enable_q);
        10'd34:  read_data = 32'(irq_raw);
        default: read_data = '0;
      endcase
    end
  end

  // writes
  logic e5_refuse_q;
  logic [N_IRQ-1:0] irq_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      e5_mode_q <= E5_FULL_BAND;
      e5_change_q <= 1'b0;
      e5_refuse_q <= 1'b0;
      error_q <= 1'b0;
      if_rate_q <= '0;
      if_rate_lo_q <= '0;
      irq_enable_q <= '0;
      irq_clear_q <= '0;
      ring_enable_q <= '0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q <= {N_HOST_RINGS{MinSizeLog2}};
      ring_rd_q <= '0;
      ring_cfg_reset_q <= '0;
      ring_rearm_q <= '0;
    end else begin
      e5_change_q <= 1'b0;
      e5_refuse_q <= 1'b0;
      error_q <= 1'b0;
      irq_clear_q <= '0;
      ring_cfg_reset_q <= '0;
      ring_rearm_q <= '0;

      if (write) begin
        if (global_index >= 10'd64) begin
          case (ring_reg)
            4'd0, 4'd1, 4'd2: begin
              if (ring_enable_q[ring_sel] || ring_busy[ring_sel]) begin
                error_q <= 1'b1;
              end else begin
                ring_cfg_reset_q[ring_sel] <= 1'b1;
                ring_rd_q[ring_sel] <= '0;
                if (ring_reg == 4'd0) begin
                  ring_base_lo_q[ring_sel] <=
                      merge_base(ring_base_lo_q[ring_sel], data, write_strobe);
                end else if (ring_reg == 4'd1) begin
                  ring_base_hi_q[ring_sel] <= write_strobe[0] ? data[7:0] : ring_base_hi_q[ring_sel];
                end else if (write_strobe[0]) begin
                  ring_size_q[ring_sel] <= data[4:0] < MinSizeLog2 ? MinSizeLog2 : data[4:0];
                end
              end
            end
            4'd4: begin
              ring_rd_q[ring_sel] <=
                  merge_index(ring_rd_q[ring_sel], data, write_strobe, ring_size_q[ring_sel]);
            end
            4'd5: begin
              if (write_strobe[0]) begin
                ring_enable_q[ring_sel] <= data[0];
                if (data[1] && ring_stopped[ring_sel]) begin
                  if (ring_busy[ring_sel]) error_q <= 1'b1;
                  else ring_rearm_q[ring_sel] <= 1'b1;
                end
                if (data[1] && ring_stopped[ring_sel] && ring_busy[ring_sel]) begin
                  ring_enable_q[ring_sel] <= ring_enable_q[ring_sel];
                end
              end
            end
            default: begin
            end
          endcase
        end else if (global_index >= 10'd8 && global_index <= 10'd15) begin
          if (global_index[0]) begin
            if_rate_q[global_index[2:1]] <= {
              merge_half(if_rate_q[global_index[2:1]][47:32], data, write_strobe),
              if_rate_lo_q[global_index[2:1]]
            };
          end else begin
            if_rate_lo_q[global_index[2:1]] <=
                merge_bytes(if_rate_lo_q[global_index[2:1]], data, write_strobe);
          end
        end else begin
          case (global_index)
            10'd4: if (write_strobe[0]) enable_q <= data[0];
            10'd5: begin
              if (write_strobe[0]) begin
                if (e5_active || snapshot_active) begin
                  e5_refuse_q <= 1'b1;
                end else if (e5_mode_t'(data[0]) != e5_mode_q) begin
                  e5_mode_q   <= e5_mode_t'(data[0]);
                  e5_change_q <= 1'b1;
                end
              end
            end
            10'd32:
            irq_clear_q <= data[N_IRQ-1:0] & {{(N_IRQ - 8) {write_strobe[1]}}, {8{write_strobe[0]}}};
            10'd33: begin
              irq_enable_q <= N_IRQ'(merge_bytes(32'(irq_enable_q), data, write_strobe));
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  assign write_error = error_q;
  assign e5_refuse = e5_refuse_q;
  assign irq_enable = irq_enable_q;
  assign irq_clear = irq_clear_q;
  assign enable = enable_q;
  assign e5_mode = e5_mode_q;
  assign e5_mode_change = e5_change_q;
  assign if_rate = if_rate_q;

  for (genvar ring = 0; ring < N_HOST_RINGS; ring++) begin : g_ring_cfg
    assign ring_base[ring] = {ring_base_hi_q[ring], ring_base_lo_q[ring], 12'h000};
  end

  assign ring_enable = ring_enable_q;
  assign ring_size_log2 = ring_size_q;
  assign ring_rd_index = ring_rd_q;
  assign ring_cfg_reset = ring_cfg_reset_q;
  assign ring_rearm = ring_rearm_q;

endmodule
