module rb_dec
  import rb_pkg::*;
  import rb_dec_pkg::*;
#(
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32,
    parameter int unsigned MEM_WORDS = 2048,
    parameter int unsigned JOBS = 128
) (
    input logic clk,
    input logic rst_n,

    rb_sym_if.sink      symbols,
    rb_reg_if.unit      regs,
    rb_record_if.source record,

    input  logic [L1_CHANNELS+E5_CHANNELS-1:0] chan_four_quad,
    output logic                               irq_drop,
    output logic                               irq_cfg_error
);

  localparam int unsigned Channels = L1_CHANNELS + E5_CHANNELS;
  localparam int unsigned Streams = Channels + E5_CHANNELS;
  localparam int unsigned CodeEntryW = LDPC_COL_W + 1 + DEC_COEF_W;

  // settings
  dec_stream_cfg_t stream_cfg[Streams];
  dec_region_t stream_region[Streams];
  dec_format_t formats[DEC_FORMATS];
  dec_code_t codes[DEC_CODES];
  logic commit_valid;
  logic [DEC_STREAM_W-1:0] commit_stream;
  logic [DEC_STREAM_W-1:0] status_stream;
  logic [REG_DATA_W-1:0] status_word;

  // code memory host port
  logic code_req_valid;
  logic code_req_ready;
  logic code_req_write;
  logic [DEC_CODE_ADDR_W-1:0] code_req_addr;
  logic [CodeEntryW-1:0] code_req_wdata;
  logic code_resp_valid;
  logic [CodeEntryW-1:0] code_resp_rdata;

  // events
  logic ev_drop;
  logic ev_flushed;
  logic ev_lost;
  logic ev_frame;
  logic ev_fail;
  logic ev_slip;

  rb_dec_regs #(
      .L1_CHANNELS(L1_CHANNELS),
      .E5_CHANNELS(E5_CHANNELS),
      .MEM_WORDS  (MEM_WORDS),
      .JOBS       (JOBS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs),
      .stream_cfg     (stream_cfg),
      .stream_region  (stream_region),
      .formats        (formats),
      .codes          (codes),
      .commit_valid   (commit_valid),
      .commit_stream  (commit_stream),
      .chan_four_quad (chan_four_quad),
      .status_stream  (status_stream),
      .status_word    (status_word),
      .code_req_valid (code_req_valid),
      .code_req_ready (code_req_ready),
      .code_req_write (code_req_write),
      .code_req_addr  (code_req_addr),
      .code_req_wdata (code_req_wdata),
      .code_resp_valid(code_resp_valid),
      .code_resp_rdata(code_resp_rdata),
      .ev_drop        (ev_drop),
      .ev_flushed     (ev_flushed),
      .ev_lost        (ev_lost),
      .ev_frame       (ev_frame),
      .ev_fail        (ev_fail),
      .ev_slip        (ev_slip),
      .irq_cfg_error  (irq_cfg_error)
  );

  // stream front to job path
  logic job_valid;
  logic job_ready;
  dec_job_t job;
  logic job_abort;
  logic job_copied;
  logic mem_rd_valid;
  logic mem_rd_ready;
  logic [DEC_WORD_ADDR_W-1:0] mem_rd_addr;
  logic mem_rd_data_valid;
  logic [DEC_WORD_W-1:0] mem_rd_data;

  rb_dec_front #(
      .L1_CHANNELS(L1_CHANNELS),
      .E5_CHANNELS(E5_CHANNELS),
      .MEM_WORDS  (MEM_WORDS),
      .JOBS       (JOBS)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .symbols          (symbols),
      .stream_cfg       (stream_cfg),
      .stream_region    (stream_region),
      .formats          (formats),
      .commit_valid     (commit_valid),
      .commit_stream    (commit_stream),
      .status_stream    (status_stream),
      .status_word      (status_word),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job              (job),
      .job_abort        (job_abort),
      .job_copied       (job_copied),
      .mem_rd_valid     (mem_rd_valid),
      .mem_rd_ready     (mem_rd_ready),
      .mem_rd_addr      (mem_rd_addr),
      .mem_rd_data_valid(mem_rd_data_valid),
      .mem_rd_data      (mem_rd_data),
      .ev_drop          (ev_drop),
      .ev_flushed       (ev_flushed),
      .ev_lost          (ev_lost)
  );

  // engine ports
  logic [31:0] buf_rd_data;
  logic vit_buf_rd_en;
  logic [DEC_BUF_ADDR_W-4:0] vit_buf_rd_addr;
  logic vit_bit_valid;
  logic [DEC_PART_BITS_W-1:0] vit_bit_addr;
  logic vit_bit_value;
  logic vit_start_valid;
  logic vit_start_ready;
  logic vit_start_continuous;
  logic vit_start_zero;
  dec_code_ctrl_t vit_start_code;
  logic [VIT_STEP_W-1:0] vit_start_steps;
  logic [VIT_STEP_W-1:0] vit_start_bits;
  logic [DEC_BUF_ADDR_W-1:0] vit_start_base;
  logic [VIT_STATES*VIT_SAVE_W-1:0] vit_start_metrics;
  logic vit_done_valid;
  logic [VIT_COST_W-1:0] vit_done_cost;
  logic [VIT_STATES*VIT_SAVE_W-1:0] vit_done_metrics;
  logic ldpc_buf_rd_en;
  logic [DEC_BUF_ADDR_W-4:0] ldpc_buf_rd_addr;
  logic ldpc_bit_valid;
  logic [DEC_PART_BITS_W-1:0] ldpc_bit_addr;
  logic ldpc_bit_value;
  logic ldpc_start_valid;
  logic ldpc_start_ready;
  dec_code_t ldpc_start_code;
  logic [DEC_BUF_ADDR_W-1:0] ldpc_start_base;
  logic ldpc_done_valid;
  logic ldpc_done_syndrome_zero;
  logic [LDPC_ITER_W-1:0] ldpc_done_iterations;
  logic ldpc_code_want;
  logic ldpc_code_read;
  logic [DEC_CODE_ADDR_W-2:0] ldpc_code_word;
  logic gf_buf_rd_en;
  logic [DEC_BUF_ADDR_W-4:0] gf_buf_rd_addr;
  logic gf_bit_valid;
  logic [DEC_PART_BITS_W-1:0] gf_bit_addr;
  logic gf_bit_value;
  logic gf_start_valid;
  logic gf_start_ready;
  dec_code_t gf_start_code;
  logic [DEC_BUF_ADDR_W-1:0] gf_start_base;
  logic gf_done_valid;
  logic gf_done_syndrome_zero;
  logic [LDPC_ITER_W-1:0] gf_done_iterations;
  logic gf_code_want;
  logic gf_code_read;
  logic [DEC_CODE_ADDR_W-2:0] gf_code_word;
  logic [2*CodeEntryW-1:0] code_data;
  logic code_stall;

  rb_dec_job #(
      .L1_CHANNELS(L1_CHANNELS),
      .E5_CHANNELS(E5_CHANNELS)
  ) u_job (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .job_valid              (job_valid),
      .job_ready              (job_ready),
      .job                    (job),
      .job_abort              (job_abort),
      .job_copied             (job_copied),
      .mem_rd_valid           (mem_rd_valid),
      .mem_rd_ready           (mem_rd_ready),
      .mem_rd_addr            (mem_rd_addr),
      .mem_rd_data_valid      (mem_rd_data_valid),
      .mem_rd_data            (mem_rd_data),
      .formats                (formats),
      .codes                  (codes),
      .vit_buf_rd_en          (vit_buf_rd_en),
      .vit_buf_rd_addr        (vit_buf_rd_addr),
      .vit_bit_valid          (vit_bit_valid),
      .vit_bit_addr           (vit_bit_addr),
      .vit_bit_value          (vit_bit_value),
      .ldpc_buf_rd_en         (ldpc_buf_rd_en),
      .ldpc_buf_rd_addr       (ldpc_buf_rd_addr),
      .ldpc_bit_valid         (ldpc_bit_valid),
      .ldpc_bit_addr          (ldpc_bit_addr),
      .ldpc_bit_value         (ldpc_bit_value),
      .gf_buf_rd_en           (gf_buf_rd_en),
      .gf_buf_rd_addr         (gf_buf_rd_addr),
      .gf_bit_valid           (gf_bit_valid),
      .gf_bit_addr            (gf_bit_addr),
      .gf_bit_value           (gf_bit_value),
      .buf_rd_data            (buf_rd_data),
      .vit_start_valid        (vit_start_valid),
      .vit_start_ready        (vit_start_ready),
      .vit_start_continuous   (vit_start_continuous),
      .vit_start_zero         (vit_start_zero),
      .vit_start_code         (vit_start_code),
      .vit_start_steps        (vit_start_steps),
      .vit_start_bits         (vit_start_bits),
      .vit_start_base         (vit_start_base),
      .vit_start_metrics      (vit_start_metrics),
      .vit_done_valid         (vit_done_valid),
      .vit_done_cost          (vit_done_cost),
      .vit_done_metrics       (vit_done_metrics),
      .ldpc_start_valid       (ldpc_start_valid),
      .ldpc_start_ready       (ldpc_start_ready),
      .ldpc_start_code        (ldpc_start_code),
      .ldpc_start_base        (ldpc_start_base),
      .ldpc_done_valid        (ldpc_done_valid),
      .ldpc_done_syndrome_zero(ldpc_done_syndrome_zero),
      .ldpc_done_iterations   (ldpc_done_iterations),
      .gf_start_valid         (gf_start_valid),
      .gf_start_ready         (gf_start_ready),
      .gf_start_code          (gf_start_code),
      .gf_start_base          (gf_start_base),
      .gf_done_valid          (gf_done_valid),
      .gf_done_syndrome_zero  (gf_done_syndrome_zero),
      .gf_done_iterations     (gf_done_iterations),
      .record                 (record),
      .ev_frame               (ev_frame),
      .ev_fail                (ev_fail),
      .ev_slip                (ev_slip)
  );

  rb_dec_vit u_vit (
      .clk             (clk),
      .rst_n           (rst_n),
      .buf_rd_en       (vit_buf_rd_en),
      .buf_rd_addr     (vit_buf_rd_addr),
      .buf_rd_data     (buf_rd_data),
      .bit_valid       (vit_bit_valid),
      .bit_addr        (vit_bit_addr),
      .bit_value       (vit_bit_value),
      .start_valid     (vit_start_valid),
      .start_ready     (vit_start_ready),
      .start_continuous(vit_start_continuous),
      .start_zero      (vit_start_zero),
      .start_code      (vit_start_code),
      .start_steps     (vit_start_steps),
      .start_bits      (vit_start_bits),
      .start_base      (vit_start_base),
      .start_metrics   (vit_start_metrics),
      .done_valid      (vit_done_valid),
      .done_cost       (vit_done_cost),
      .done_metrics    (vit_done_metrics)
  );

  rb_dec_ldpc u_ldpc (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (ldpc_start_valid),
      .start_ready       (ldpc_start_ready),
      .start_code        (ldpc_start_code),
      .start_base        (ldpc_start_base),
      .done_valid        (ldpc_done_valid),
      .done_syndrome_zero(ldpc_done_syndrome_zero),
      .done_iterations   (ldpc_done_iterations),
      .buf_rd_en         (ldpc_buf_rd_en),
      .buf_rd_addr       (ldpc_buf_rd_addr),
      .buf_rd_data       (buf_rd_data),
      .bit_valid         (ldpc_bit_valid),
      .bit_addr          (ldpc_bit_addr),
      .bit_value         (ldpc_bit_value),
      .code_want         (ldpc_code_want),
      .code_read         (ldpc_code_read),
      .code_word         (ldpc_code_word),
      .code_data         (code_data),
      .code_stall        (code_stall)
  );

  rb_dec_gf u_gf (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (gf_start_valid),
      .start_ready       (gf_start_ready),
      .start_code        (gf_start_code),
      .start_base        (gf_start_base),
      .done_valid        (gf_done_valid),
      .done_syndrome_zero(gf_done_syndrome_zero),
      .done_iterations   (gf_done_iterations),
      .buf_rd_en         (gf_buf_rd_en),
      .buf_rd_addr       (gf_buf_rd_addr),
      .buf_rd_data       (buf_rd_data),
      .bit_valid         (gf_bit_valid),
      .bit_addr          (gf_bit_addr),
      .bit_value         (gf_bit_value),
      .code_want         (gf_code_want),
      .code_read         (gf_code_read),
      .code_word         (gf_code_word),
      .code_data         (code_data),
      .code_stall        (code_stall)
  );

  // code memory, shared by the two LDPC engines of which one runs at a time
  logic code_want;
  logic code_read;
  logic [DEC_CODE_ADDR_W-2:0] code_word;

  assign code_want = ldpc_code_want || gf_code_want;
  assign code_read = ldpc_code_read || gf_code_read;
  assign code_word = ldpc_code_read ? ldpc_code_word : gf_code_word;

  rb_dec_ldpc_code u_code (
      .clk            (clk),
      .rst_n          (rst_n),
      .engine_want    (code_want),
      .engine_read    (code_read),
      .engine_word    (code_word),
      .engine_data    (code_data),
      .engine_stall   (code_stall),
      .code_req_valid (code_req_valid),
      .code_req_ready (code_req_ready),
      .code_req_write (code_req_write),
      .code_req_addr  (code_req_addr),
      .code_req_wdata (code_req_wdata),
      .code_resp_valid(code_resp_valid),
      .code_resp_rdata(code_resp_rdata)
  );

  // interrupts
  always_ff @(posedge clk) begin
    if (!rst_n) irq_drop <= 1'b0;
    else irq_drop <= ev_drop;
  end

endmodule
