module rb_top
  import rb_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned L1_CHANNELS = 48,
    parameter int unsigned E5_CHANNELS = 32,
    parameter int unsigned DEC_MEM_WORDS = 2048,
    parameter int unsigned DEC_JOBS = 128
) (
    input logic fe_clk,
    input logic fe_rst_n,
    input logic core_clk,
    input logic core_rst_n,

    // sample ports
    input logic                l1_valid,
    input logic [SAMPLE_W-1:0] l1_i,
    input logic [SAMPLE_W-1:0] l1_q,
    input logic                e5_valid,
    input logic [SAMPLE_W-1:0] e5_i,
    input logic [SAMPLE_W-1:0] e5_q,
    input logic                e5_sb,

    // front-end outputs and time
    output logic [rb_intake_pkg::GAIN_W-1:0] agc_l1_gain,
    output logic [rb_intake_pkg::GAIN_W-1:0] agc_e5a_gain,
    output logic [rb_intake_pkg::GAIN_W-1:0] agc_e5b_gain,
    output logic                             pps_out,
    input  logic                             time_mark,

    // AXI4-Lite slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [ AXI_PROT_W-1:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [ AXI_RESP_W-1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [ AXI_PROT_W-1:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [ AXI_RESP_W-1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // AXI4 write master
    output logic [   AXI_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic [AXI_CACHE_W-1:0] m_axi_awcache,
    output logic [ AXI_PROT_W-1:0] m_axi_awprot,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ BEAT_BYTES-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    input  logic [   AXI_ID_W-1:0] m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,

    output logic irq
);

  // resets
  logic fe_rst_sync_n;
  logic core_rst_sync_n;

  rb_sync_rst u_fe_rst (
      .clk     (fe_clk),
      .rst_in_n(fe_rst_n),
      .rst_n   (fe_rst_sync_n)
  );

  rb_sync_rst u_core_rst (
      .clk     (core_clk),
      .rst_in_n(core_rst_n),
      .rst_n   (core_rst_sync_n)
  );

  // unit connections
  rb_group_if l1_group ();
  rb_group_if e5_group ();
  rb_ring_rd_if lane_rd[LANES] ();
  rb_ring_rd_if snap_rd ();
  rb_ring_status_if ring_status ();
  rb_job_if lane_job[LANES] ();
  rb_writeback_if lane_wb[LANES] ();
  rb_dump_if lane_dump[LANES] ();
  rb_chip_if chip[LANES+1] ();
  rb_disc_if comb_disc ();
  rb_nco_update_if nco_update ();
  rb_nco_update_if loop_update ();
  logic [SYNC_TOL_W-1:0] sync_tol_signed;
  logic [SYNC_TOL_W-1:0] sync_tol_magnitude;
  rb_sym_if sym_link ();
  rb_sec_rd_if sec_rd ();
  rb_init_if loop_init ();
  rb_record_if records[N_HOST_RINGS] ();
  rb_reg_if unit_reg[N_REG_UNITS] ();
  rb_ctl_if ctl ();
  rb_chan_status_if chan_status ();
  rb_mem_wr_if mem_wr ();

  e5_mode_t e5_mode;
  e5_mode_t fe_e5_mode;
  logic e5_mode_change;
  logic fe_configured;
  logic enable;
  logic e5_active;
  logic [TICK_W-1:0] fe_tick;
  // verilator lint_off UNUSEDSIGNAL
  // the host counts refused starts itself
  logic [EVENT_COUNT_W-1:0] refused_start_count;
  // verilator lint_on UNUSEDSIGNAL
  logic [EVENT_COUNT_W-1:0] l1_drop_count;
  logic [EVENT_COUNT_W-1:0] e5_drop_count;
  logic [EVENT_COUNT_W-1:0] late_count;
  logic [EVENT_COUNT_W-1:0] overrun_count;
  logic irq_late;
  logic irq_time_mark;
  logic [LANES-1:0] job_fire;
  job_t job_seen[LANES];
  logic [L1_CHANNELS+E5_CHANNELS-1:0] chan_live;
  logic [L1_CHANNELS+E5_CHANNELS-1:0][CHUNK_W-1:0] chan_next_chunk;
  stream_t [L1_CHANNELS+E5_CHANNELS-1:0] chan_stream;
  logic [L1_CHANNELS+E5_CHANNELS-1:0] chan_ended;
  logic irq_restart;
  logic irq_acq_done;
  logic snapshot_active;
  logic irq_loop_lock;
  logic irq_coast_timeout;
  logic irq_overrun;
  logic [N_IRQ-1:0] irq_event;
  logic [N_STREAMS-1:0][IF_RATE_W-1:0] if_rate;
  logic [L1_CHANNELS+E5_CHANNELS-1:0] chan_four_quad;
  logic irq_dec_drop;
  logic irq_dec_cfg_error;

  // sample intake and crossing
  rb_intake u_intake (
      .fe_clk       (fe_clk),
      .fe_rst_n     (fe_rst_sync_n),
      .l1_valid     (l1_valid),
      .l1_i         (l1_i),
      .l1_q         (l1_q),
      .e5_valid     (e5_valid),
      .e5_i         (e5_i),
      .e5_q         (e5_q),
      .e5_sb        (e5_sb),
      .agc_l1_gain  (agc_l1_gain),
      .agc_e5a_gain (agc_e5a_gain),
      .agc_e5b_gain (agc_e5b_gain),
      .fe_tick      (fe_tick),
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_sync_n),
      .l1_group     (l1_group),
      .e5_group     (e5_group),
      .cfg_e5_mode  (e5_mode),
      .cfg_req      (e5_mode_change),
      .fe_e5_mode   (fe_e5_mode),
      .fe_configured(fe_configured),
      .l1_drop_count(l1_drop_count),
      .e5_drop_count(e5_drop_count),
      .reg_bus      (unit_reg[REG_UNIT_INTAKE])
  );

  // ring buffers
  rb_ring #(
      .LANES(LANES)
  ) u_ring (
      .clk          (core_clk),
      .rst_n        (core_rst_sync_n),
      .l1_group     (l1_group),
      .e5_group     (e5_group),
      .lane_rd      (lane_rd),
      .snap_rd      (snap_rd),
      .status       (ring_status),
      .overrun_count(overrun_count),
      .irq_overrun  (irq_overrun)
  );

  // acquisition engine
  rb_acq u_acq (
      .clk            (core_clk),
      .rst_n          (core_rst_sync_n),
      .regs           (unit_reg[REG_UNIT_ACQ]),
      .snap_rd        (snap_rd),
      .ring_status    (ring_status),
      .chip           (chip[LANES]),
      .record         (records[RING_ACQ]),
      .snapshot_active(snapshot_active),
      .irq_done       (irq_acq_done)
  );

  // scheduler and contexts
  rb_sched #(
      .LANES      (LANES),
      .L1_CHANNELS(L1_CHANNELS),
      .E5_CHANNELS(E5_CHANNELS)
  ) u_sched (
      .clk                (core_clk),
      .rst_n              (core_rst_sync_n),
      .lane_job           (lane_job),
      .lane_wb            (lane_wb),
      .nco_update         (nco_update),
      .loop_init          (loop_init),
      .ctl                (ctl),
      .chan_status        (chan_status),
      .ring_status        (ring_status),
      .enable             (enable),
      .if_rate            (if_rate),
      .late_count         (late_count),
      .refused_start_count(refused_start_count),
      .irq_late           (irq_late),
      .irq_restart        (irq_restart),
      .e5_active          (e5_active),
      .chan_live          (chan_live),
      .chan_next_chunk    (chan_next_chunk),
      .chan_stream        (chan_stream),
      .chan_ended         (chan_ended)
  );

  // correlator lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    rb_lane #(
        .LANE(lane)
    ) u_lane (
        .clk      (core_clk),
        .rst_n    (core_rst_sync_n),
        .job      (lane_job[lane]),
        .writeback(lane_wb[lane]),
        .dump     (lane_dump[lane]),
        .ring     (lane_rd[lane]),
        .chip     (chip[lane])
    );

    assign job_fire[lane] = lane_job[lane].valid && lane_job[lane].ready;
    assign job_seen[lane] = lane_job[lane].job;
  end

  // code generation
  rb_code #(
      .LANES   (LANES),
      .CHANNELS(L1_CHANNELS + E5_CHANNELS)
  ) u_code (
      .clk   (core_clk),
      .rst_n (core_rst_sync_n),
      .chip  (chip),
      .mem_wr(mem_wr),
      .sec_rd(sec_rd)
  );

  // combiner and loops
  rb_comb #(
      .LANES      (LANES),
      .L1_CHANNELS(L1_CHANNELS)
  ) u_comb (
      .clk               (core_clk),
      .rst_n             (core_rst_sync_n),
      .dump              (lane_dump),
      .disc              (comb_disc),
      .record            (records[RING_DUMP]),
      .regs              (unit_reg[REG_UNIT_COMB]),
      .e5_mode           (e5_mode),
      .sync_tol_signed   (sync_tol_signed),
      .sync_tol_magnitude(sync_tol_magnitude)
  );

  rb_loop u_loop (
      .clk              (core_clk),
      .rst_n            (core_rst_sync_n),
      .disc             (comb_disc),
      .update           (loop_update),
      .init             (loop_init),
      .regs             (unit_reg[REG_UNIT_LOOP]),
      .irq_lock         (irq_loop_lock),
      .irq_coast_timeout(irq_coast_timeout)
  );

  // measurement, PPS and time marks
  rb_meas #(
      .LANES   (LANES),
      .CHANNELS(L1_CHANNELS + E5_CHANNELS)
  ) u_meas (
      .fe_clk         (fe_clk),
      .fe_rst_n       (fe_rst_sync_n),
      .fe_tick        (fe_tick),
      .time_mark      (time_mark),
      .pps_out        (pps_out),
      .clk            (core_clk),
      .rst_n          (core_rst_sync_n),
      .regs           (unit_reg[REG_UNIT_MEAS]),
      .record         (records[RING_MEAS]),
      .ring_status    (ring_status),
      .chan_live      (chan_live),
      .chan_next_chunk(chan_next_chunk),
      .chan_stream    (chan_stream),
      .chan_ended     (chan_ended),
      .job_fire       (job_fire),
      .job            (job_seen),
      .irq_time_mark  (irq_time_mark)
  );

  // bit synchronization
  rb_sync #(
      .CHANNELS(L1_CHANNELS + E5_CHANNELS)
  ) u_sync (
      .clk          (core_clk),
      .rst_n        (core_rst_sync_n),
      .disc         (comb_disc),
      .loop_update  (loop_update),
      .update       (nco_update),
      .record       (records[RING_SYM]),
      .sec_rd       (sec_rd),
      .symbols      (sym_link),
      .tol_signed   (sync_tol_signed),
      .tol_magnitude(sync_tol_magnitude)
  );

  // symbol decoder
  rb_dec #(
      .L1_CHANNELS(L1_CHANNELS),
      .E5_CHANNELS(E5_CHANNELS),
      .MEM_WORDS  (DEC_MEM_WORDS),
      .JOBS       (DEC_JOBS)
  ) u_dec (
      .clk           (core_clk),
      .rst_n         (core_rst_sync_n),
      .symbols       (sym_link),
      .regs          (unit_reg[REG_UNIT_DEC]),
      .record        (records[RING_DEC]),
      .chan_four_quad(chan_four_quad),
      .irq_drop      (irq_dec_drop),
      .irq_cfg_error (irq_dec_cfg_error)
  );

  // interrupt events from the units
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_OVERRUN] = irq_overrun;
    irq_event[IRQ_LATE] = irq_late;
    irq_event[IRQ_STREAM_RESTART] = irq_restart;
    irq_event[IRQ_ACQ_DONE] = irq_acq_done;
    irq_event[IRQ_LOCK] = irq_loop_lock;
    irq_event[IRQ_COAST_TIMEOUT] = irq_coast_timeout;
    irq_event[IRQ_TIME_MARK] = irq_time_mark;
    irq_event[IRQ_DEC_DROP] = irq_dec_drop;
    irq_event[IRQ_CFG_ERROR] = irq_dec_cfg_error;
  end

  // host interface and DMA
  rb_host #(
      .L1_CHANNELS  (L1_CHANNELS),
      .E5_CHANNELS  (E5_CHANNELS),
      .LANES        (LANES),
      .RECORD_INPUTS(N_HOST_RINGS)
  ) u_host (
      .clk            (core_clk),
      .rst_n          (core_rst_sync_n),
      .rst_pin_n      (core_rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .ctl            (ctl),
      .chan_status    (chan_status),
      .mem_wr         (mem_wr),
      .records        (records),
      .unit_reg       (unit_reg),
      .e5_active      (e5_active),
      .snapshot_active(snapshot_active),
      .late_count     (late_count),
      .overrun_count  (overrun_count),
      .fe_configured  (fe_configured),
      .fe_e5_mode     (fe_e5_mode),
      .l1_drop_count  (l1_drop_count),
      .e5_drop_count  (e5_drop_count),
      .stream_written (ring_status.written),
      .stream_origin  (ring_status.origin),
      .stream_running (ring_status.running),
      .irq_event      (irq_event),
      .enable         (enable),
      .e5_mode        (e5_mode),
      .e5_mode_change (e5_mode_change),
      .if_rate        (if_rate),
      .irq            (irq),
      .chan_four_quad (chan_four_quad)
  );

endmodule
