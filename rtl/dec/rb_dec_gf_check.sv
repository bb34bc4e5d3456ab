module rb_dec_gf_check
  import rb_pkg::*;
  import rb_dec_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  gf_vector_t in_vector,
    input  logic       in_last,
    output logic       out_valid,
    output gf_vector_t out_vector,
    output logic       out_last
);

  localparam int unsigned PositionWidth = $clog2(GF_DEGREE_MAX);
  localparam int unsigned PassWidth = 4;
  localparam int unsigned VectorWidth = $bits(gf_vector_t);
  localparam int unsigned ConvLatency = 2;
  localparam int unsigned PassTicks = GF_SIZE + ConvLatency;
  localparam int unsigned TickWidth = $clog2(PassTicks);
  localparam logic [PositionWidth-1:0] PositionLast = PositionWidth'(GF_DEGREE_MAX - 1);

  // operand reads for the next pass, each loaded the cycle after its read
  localparam logic [TickWidth-1:0] TickLast = TickWidth'(PassTicks - 1);
  localparam logic [TickWidth-1:0] TickReadForwardX = TickLast - 4;
  localparam logic [TickWidth-1:0] TickReadBackwardX = TickLast - 3;
  localparam logic [TickWidth-1:0] TickReadForwardY = TickLast - 2;
  localparam logic [TickWidth-1:0] TickReadBackwardY = TickLast - 1;

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [PassWidth-1:0] pass_t;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_RUN,
    CHECK_DRAIN,
    CHECK_OUT
  } check_state_t;

  typedef enum logic [1:0] {
    BANK_INPUT,
    BANK_OUTPUT,
    BANK_BACKWARD
  } bank_t;

  typedef struct packed {
    bank_t     bank;
    position_t address;
  } slot_t;

  typedef struct packed {
    logic  chain;
    logic  backward_active;
    slot_t forward_x;
    slot_t forward_y;
    slot_t backward_x;
    slot_t backward_y;
  } operands_t;

  typedef struct packed {
    slot_t forward;
    slot_t backward;
  } results_t;

  typedef enum logic [1:0] {
    LOAD_FORWARD_X,
    LOAD_BACKWARD_X,
    LOAD_FORWARD_Y,
    LOAD_BACKWARD_Y
  } load_t;

  // Passes below last - 1 advance the forward chain F(k) = F(k-1) * U(k) and the backward
  // chain B(last-k) = B(last-k+1) * U(last-k). The rest combine V(i) = F(i-1) * B(i+1), two at a
  // time. F(k) goes to output slot k + 1, where V(k + 1) later replaces it, and B(1) is V(0).
  function automatic operands_t pass_operands(input pass_t pass, input position_t last);
    operands_t operands;
    pass_t     chain_passes;
    pass_t     forward_index;
    pass_t     backward_index;
    operands = '0;
    chain_passes = pass_t'(last) - 1'b1;
    if (pass < chain_passes) begin
      operands.chain = 1'b1;
      operands.backward_active = 1'b1;
      operands.forward_x = '{BANK_INPUT, position_t'(pass + 1'b1)};
      operands.backward_x = '{BANK_INPUT, last - position_t'(pass + 1'b1)};
    end else begin
      forward_index = ((pass - chain_passes) << 1) + 1'b1;
      backward_index = forward_index + 1'b1;
      operands.backward_active = backward_index <= chain_passes;
      if (forward_index == 1) begin
        operands.forward_x = '{BANK_INPUT, position_t'(0)};
      end else begin
        operands.forward_x = '{BANK_OUTPUT, position_t'(forward_index)};
      end
      if (forward_index == chain_passes) begin
        operands.forward_y = '{BANK_INPUT, last};
      end else begin
        operands.forward_y = '{BANK_BACKWARD, position_t'(forward_index + 1'b1)};
      end
      operands.backward_x = '{BANK_OUTPUT, position_t'(backward_index)};
      if (backward_index == chain_passes) begin
        operands.backward_y = '{BANK_INPUT, last};
      end else begin
        operands.backward_y = '{BANK_BACKWARD, position_t'(backward_index + 1'b1)};
      end
    end
    return operands;
  endfunction

  function automatic results_t pass_results(input pass_t pass, input position_t last);
    results_t results;
    pass_t    chain_passes;
    pass_t    forward_index;
    chain_passes = pass_t'(last) - 1'b1;
    if (pass < chain_passes) begin
      results.forward = '{BANK_OUTPUT, position_t'(pass + pass_t'(2))};
      if (pass_t'(last) - pass >= 3) begin
        results.backward = '{BANK_BACKWARD, last - position_t'(pass + 1'b1)};
      end else begin
        results.backward = '{BANK_OUTPUT, position_t'(0)};
      end
    end else begin
      forward_index = ((pass - chain_passes) << 1) + 1'b1;
      results.forward = '{BANK_OUTPUT, position_t'(forward_index)};
      results.backward = '{BANK_OUTPUT, position_t'(forward_index + 1'b1)};
    end
    return results;
  endfunction

  // control
  check_state_t                 state_q;
  position_t                    position_q;
  position_t                    last_q;
  position_t                    out_index_q;
  pass_t                        pass_q;
  pass_t                        pass_last_q;
  logic         [TickWidth-1:0] tick_q;
  logic                         receive;
  logic                         row_end;
  logic                         run;
  logic                         tick_last;
  logic                         pass_more;
  operands_t                    plan_next;
  results_t                     results_now;

  assign receive = in_valid && state_q == CHECK_IDLE;
  assign row_end = receive && (in_last || position_q == PositionLast);
  assign run = state_q == CHECK_RUN;
  assign tick_last = run && tick_q == TickLast;
  assign pass_more = pass_q != pass_last_q;
  assign plan_next = pass_operands(pass_q + 1'b1, last_q);
  assign results_now = pass_results(pass_q, last_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CHECK_IDLE;
      position_q <= '0;
      last_q <= '0;
      out_index_q <= '0;
      pass_q <= '0;
      pass_last_q <= '0;
      tick_q <= '0;
    end else begin
      case (state_q)
        CHECK_IDLE: begin
          if (row_end) begin
            position_q <= '0;
            last_q <= position_q;
            pass_last_q <= pass_t'(position_q) + (pass_t'(position_q) >> 1) - pass_t'(2);
            pass_q <= '0;
            tick_q <= '0;
            out_index_q <= '0;
            state_q <= position_q >= 2 ? CHECK_RUN : CHECK_OUT;
          end else if (receive) begin
            position_q <= position_q + 1'b1;
          end
        end
        CHECK_RUN: begin
          if (tick_last) begin
            tick_q <= '0;
            pass_q <= pass_q + 1'b1;
            if (!pass_more) state_q <= CHECK_DRAIN;
          end else begin
            tick_q <= tick_q + 1'b1;
          end
        end
        CHECK_DRAIN: begin
          state_q <= CHECK_OUT;
        end
        default: begin
          out_index_q <= out_index_q + 1'b1;
          if (out_index_q == last_q) state_q <= CHECK_IDLE;
        end
      endcase
    end
  end

  // operand and output reads, one a cycle
  logic             read_enable;
  slot_t            read_slot;
  logic       [3:0] read_load;
  logic       [3:0] load_q;
  bank_t            read_bank_q;
  gf_vector_t       read_vector;
  gf_vector_t       input_rdata;
  gf_vector_t       output_rdata;
  gf_vector_t       backward_rdata;

  always_comb begin
    read_enable = 1'b0;
    read_slot   = '0;
    read_load   = '0;
    if (run && pass_more) begin
      if (tick_q == TickReadForwardX) begin
        read_enable = 1'b1;
        read_slot = plan_next.forward_x;
        read_load[LOAD_FORWARD_X] = 1'b1;
      end
      if (tick_q == TickReadBackwardX && plan_next.backward_active) begin
        read_enable = 1'b1;
        read_slot = plan_next.backward_x;
        read_load[LOAD_BACKWARD_X] = 1'b1;
      end
      if (tick_q == TickReadForwardY && !plan_next.chain) begin
        read_enable = 1'b1;
        read_slot = plan_next.forward_y;
        read_load[LOAD_FORWARD_Y] = 1'b1;
      end
      if (tick_q == TickReadBackwardY && !plan_next.chain && plan_next.backward_active) begin
        read_enable = 1'b1;
        read_slot = plan_next.backward_y;
        read_load[LOAD_BACKWARD_Y] = 1'b1;
      end
    end
    if (state_q == CHECK_OUT) begin
      read_enable = 1'b1;
      if (last_q >= 2) begin
        read_slot = '{BANK_OUTPUT, out_index_q};
      end else begin
        read_slot = '{BANK_INPUT, last_q - out_index_q};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q <= '0;
      read_bank_q <= BANK_INPUT;
    end else begin
      load_q <= read_load;
      if (read_enable) read_bank_q <= read_slot.bank;
    end
  end

  always_comb begin
    case (read_bank_q)
      BANK_OUTPUT: read_vector = output_rdata;
      BANK_BACKWARD: read_vector = backward_rdata;
      default: read_vector = input_rdata;
    endcase
  end

  // convolution units
  logic       forward_start;
  logic       backward_start;
  logic       chain_next;
  logic       forward_load_x;
  logic       forward_load_y;
  logic       backward_load_x;
  logic       backward_load_y;
  logic       forward_done;
  logic       backward_done;
  gf_vector_t operand;
  gf_vector_t forward_result;
  gf_vector_t backward_result;

  // the first pass takes its operands as they arrive: U(0) and U(1) in the forward unit, and
  // U(last - 1) and U(last) in the backward unit, which loads every vector of the row
  assign forward_start = row_end && position_q >= 2 || tick_last && pass_more;
  assign backward_start = row_end && position_q >= 2 ||
      tick_last && pass_more && plan_next.backward_active;
  assign chain_next = tick_last && pass_more && plan_next.chain;
  assign forward_load_x = receive && position_q == 1 || load_q[LOAD_FORWARD_X];
  assign forward_load_y = receive && position_q == 0 || load_q[LOAD_FORWARD_Y];
  assign backward_load_x = receive && !row_end || load_q[LOAD_BACKWARD_X];
  assign backward_load_y = row_end || load_q[LOAD_BACKWARD_Y];
  assign operand = state_q == CHECK_IDLE ? in_vector : read_vector;

  rb_dec_gf_conv u_forward (
      .clk    (clk),
      .rst_n  (rst_n),
      .load_x (forward_load_x),
      .load_y (forward_load_y),
      .operand(operand),
      .chain  (chain_next),
      .start  (forward_start),
      .done   (forward_done),
      .result (forward_result)
  );

  rb_dec_gf_conv u_backward (
      .clk    (clk),
      .rst_n  (rst_n),
      .load_x (backward_load_x),
      .load_y (backward_load_y),
      .operand(operand),
      .chain  (chain_next),
      .start  (backward_start),
      .done   (backward_done),
      .result (backward_result)
  );

  // results: the forward one as its unit finishes, in the last tick, and the backward one the
  // cycle after, while the minimum registers of both units still hold them
  logic  backward_write_q;
  slot_t backward_slot_q;
  logic  forward_write;

  assign forward_write = forward_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backward_write_q <= 1'b0;
    end else begin
      backward_write_q <= backward_done;
    end
  end

  always_ff @(posedge clk) begin
    if (tick_last) backward_slot_q <= results_now.backward;
  end

  // vector banks
  logic       input_enable;
  position_t  input_address;
  logic       output_enable;
  logic       output_write;
  position_t  output_address;
  gf_vector_t output_wdata;
  logic       backward_enable;
  position_t  backward_address;
  logic       backward_write;
  logic       backward_read;
  logic       output_read;
  logic       input_read;

  assign input_read = read_enable && read_slot.bank == BANK_INPUT;
  assign output_read = read_enable && read_slot.bank == BANK_OUTPUT;
  assign backward_read = read_enable && read_slot.bank == BANK_BACKWARD;

  assign input_enable = receive || input_read;
  assign input_address = receive ? position_q : read_slot.address;

  assign output_write = forward_write || backward_write_q && backward_slot_q.bank == BANK_OUTPUT;
  assign output_enable = output_write || output_read;
  always_comb begin
    if (forward_write) begin
      output_address = results_now.forward.address;
      output_wdata   = forward_result;
    end else if (output_write) begin
      output_address = backward_slot_q.address;
      output_wdata   = backward_result;
    end else begin
      output_address = read_slot.address;
      output_wdata   = forward_result;
    end
  end

  assign backward_write   = backward_write_q && backward_slot_q.bank == BANK_BACKWARD;
  assign backward_enable  = backward_write || backward_read;
  assign backward_address = backward_write ? backward_slot_q.address : read_slot.address;

  rb_ram_sp #(
      .DEPTH(GF_DEGREE_MAX),
      .WIDTH(VectorWidth)
  ) u_input_bank (
      .clk  (clk),
      .en   (input_enable),
      .we   (receive),
      .addr (input_address),
      .wdata(in_vector),
      .rdata(input_rdata)
  );

  rb_ram_sp #(
      .DEPTH(GF_DEGREE_MAX),
      .WIDTH(VectorWidth)
  ) u_output_bank (
      .clk  (clk),
      .en   (output_enable),
      .we   (output_write),
      .addr (output_address),
      .wdata(output_wdata),
      .rdata(output_rdata)
  );

  rb_ram_sp #(
      .DEPTH(GF_DEGREE_MAX),
      .WIDTH(VectorWidth)
  ) u_backward_bank (
      .clk  (clk),
      .en   (backward_enable),
      .we   (backward_write),
      .addr (backward_address),
      .wdata(backward_result),
      .rdata(backward_rdata)
  );

  // outputs
  logic out_valid_q;
  logic out_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= state_q == CHECK_OUT;
      out_last_q  <= state_q == CHECK_OUT && out_index_q == last_q;
    end
  end

  assign out_valid  = out_valid_q;
  assign out_last   = out_last_q;
  assign out_vector = read_vector;

endmodule
