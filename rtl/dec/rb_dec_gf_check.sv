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

  // operand reads for the next pass, requested a cycle ahead and loaded the cycle after the read
  localparam logic [TickWidth-1:0] TickLast = TickWidth'(PassTicks - 1);
  localparam logic [TickWidth-1:0] TickRequestForwardX = TickLast - 5;
  localparam logic [TickWidth-1:0] TickRequestBackwardX = TickLast - 4;
  localparam logic [TickWidth-1:0] TickRequestForwardY = TickLast - 3;
  localparam logic [TickWidth-1:0] TickRequestBackwardY = TickLast - 2;

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [PassWidth-1:0] pass_t;

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_RUN,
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

  // input register
  logic       in_valid_q;
  logic       in_last_q;
  gf_vector_t in_vector_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      in_last_q   <= in_last;
      in_vector_q <= in_vector;
    end
  end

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
  operands_t                    plan_next_q;
  results_t                     results_now_q;

  assign receive = in_valid_q && state_q == CHECK_IDLE;
  assign row_end = receive && (in_last_q || position_q == PositionLast);
  assign run = state_q == CHECK_RUN;
  assign tick_last = run && tick_q == TickLast;
  assign pass_more = pass_q != pass_last_q;

  // plans of the running and the next pass, settled long before their first use near the end
  // of a pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_next_q   <= '0;
      results_now_q <= '0;
    end else begin
      plan_next_q   <= pass_operands(pass_q + 1'b1, last_q);
      results_now_q <= pass_results(pass_q, last_q);
    end
  end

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
            if (!pass_more) state_q <= CHECK_OUT;
          end else begin
            tick_q <= tick_q + 1'b1;
          end
        end
        default: begin
          out_index_q <= out_index_q + 1'b1;
          if (out_index_q == last_q) state_q <= CHECK_IDLE;
        end
      endcase
    end
  end

  // operand and output reads, one a cycle
  logic             request_valid;
  slot_t            request_slot;
  logic       [3:0] request_load;
  logic             request_out;
  logic             read_valid_q;
  slot_t            read_slot_q;
  logic       [3:0] read_load_q;
  logic             read_out_q;
  logic             read_out_last_q;
  logic       [3:0] load_q;
  bank_t            read_bank_q;
  gf_vector_t       read_vector;
  gf_vector_t       input_rdata;
  gf_vector_t       output_rdata;
  gf_vector_t       backward_rdata;

  always_comb begin
    request_valid = 1'b0;
    request_slot  = '0;
    request_load  = '0;
    request_out   = state_q == CHECK_OUT;
    if (run && pass_more) begin
      if (tick_q == TickRequestForwardX) begin
        request_valid = 1'b1;
        request_slot = plan_next_q.forward_x;
        request_load[LOAD_FORWARD_X] = 1'b1;
      end
      if (tick_q == TickRequestBackwardX && plan_next_q.backward_active) begin
        request_valid = 1'b1;
        request_slot = plan_next_q.backward_x;
        request_load[LOAD_BACKWARD_X] = 1'b1;
      end
      if (tick_q == TickRequestForwardY && !plan_next_q.chain) begin
        request_valid = 1'b1;
        request_slot = plan_next_q.forward_y;
        request_load[LOAD_FORWARD_Y] = 1'b1;
      end
      if (tick_q == TickRequestBackwardY && !plan_next_q.chain && plan_next_q.backward_active) begin
        request_valid = 1'b1;
        request_slot = plan_next_q.backward_y;
        request_load[LOAD_BACKWARD_Y] = 1'b1;
      end
    end
    if (request_out) begin
      request_valid = 1'b1;
      if (last_q >= 2) begin
        request_slot = '{BANK_OUTPUT, out_index_q};
      end else begin
        request_slot = '{BANK_OUTPUT, last_q - out_index_q};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_load_q <= '0;
      read_out_q <= 1'b0;
      read_out_last_q <= 1'b0;
      load_q <= '0;
      read_bank_q <= BANK_INPUT;
    end else begin
      read_valid_q <= request_valid;
      read_load_q <= request_load;
      read_out_q <= request_out;
      read_out_last_q <= request_out && out_index_q == last_q;
      load_q <= read_load_q;
      if (read_valid_q) read_bank_q <= read_slot_q.bank;
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid) read_slot_q <= request_slot;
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
      tick_last && pass_more && plan_next_q.backward_active;
  assign chain_next = tick_last && pass_more && plan_next_q.chain;
  assign forward_load_x = receive && position_q == 1 || load_q[LOAD_FORWARD_X];
  assign forward_load_y = receive && position_q == 0 || load_q[LOAD_FORWARD_Y];
  assign backward_load_x = receive && !row_end || load_q[LOAD_BACKWARD_X];
  assign backward_load_y = row_end || load_q[LOAD_BACKWARD_Y];
  assign operand = state_q == CHECK_IDLE ? in_vector_q : read_vector;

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
    if (tick_last) backward_slot_q <= results_now_q.backward;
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

  assign input_read = read_valid_q && read_slot_q.bank == BANK_INPUT;
  assign output_read = read_valid_q && read_slot_q.bank == BANK_OUTPUT;
  assign backward_read = read_valid_q && read_slot_q.bank == BANK_BACKWARD;

  assign input_enable = receive || input_read;
  assign input_address = receive ? position_q : read_slot_q.address;

  // The output bank also takes every input vector at its position. Rows of one or two entries
  // read them back in reverse order, and longer rows overwrite all of them with results.
  assign output_write = receive || forward_write ||
      backward_write_q && backward_slot_q.bank == BANK_OUTPUT;
  assign output_enable = output_write || output_read;

  always_comb begin
    if (receive) begin
      output_address = position_q;
      output_wdata   = in_vector_q;
    end else if (forward_write) begin
      output_address = results_now_q.forward.address;
      output_wdata   = forward_result;
    end else if (output_write) begin
      output_address = backward_slot_q.address;
      output_wdata   = backward_result;
    end else begin
      output_address = read_slot_q.address;
      output_wdata   = backward_result;
    end
  end

  assign backward_write   = backward_write_q && backward_slot_q.bank == BANK_BACKWARD;
  assign backward_enable  = backward_write || backward_read;
  assign backward_address = backward_write ? backward_slot_q.address : read_slot_q.address;

  rb_ram_sp #(
      .DEPTH(GF_DEGREE_MAX),
      .WIDTH(VectorWidth)
  ) u_input_bank (
      .clk  (clk),
      .en   (input_enable),
      .we   (receive),
      .addr (input_address),
      .wdata(in_vector_q),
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
      out_valid_q <= read_valid_q && read_out_q;
      out_last_q  <= read_valid_q && read_out_last_q;
    end
  end

  assign out_valid  = out_valid_q;
  assign out_last   = out_last_q;
  assign out_vector = output_rdata;

endmodule
