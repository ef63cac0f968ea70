// Top level of the Gresik-SCL codec.
module gsk_top
  import gsk_pkg::*;
#(
    parameter gsk_cfg_t Cfg = GskCfgBuild,
    parameter type axil_req_t = gsk_axil_req_t,
    parameter type axil_rsp_t = gsk_axil_rsp_t,
    parameter type axi_req_t = gsk_axi_req_t,
    parameter type axi_rsp_t = gsk_axi_rsp_t,
    parameter type dma_req_t = gsk_dma_req_t,
    parameter type dma_rsp_t = gsk_dma_rsp_t,
    parameter type dec_job_t = gsk_dec_job_t,
    parameter type cand_rec_t = gsk_cand_rec_t,
    parameter type task_t = gsk_task_t,
    parameter type task_result_t = gsk_task_result_t,
    parameter type plan_req_t = gsk_plan_req_t,
    parameter type plan_wr_t = gsk_plan_wr_t,
    parameter type rr_req_t = gsk_rr_req_t,
    parameter type rr_rsp_t = gsk_rr_rsp_t,
    parameter type buf_req_t = gsk_buf_rd_req_t,
    parameter type buf_rsp_t = gsk_buf_rd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite subordinate
    input  logic [  AxilAddrW-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [  AxilDataW-1:0] s_axil_wdata,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [  AxilAddrW-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [  AxilDataW-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // AXI4 manager
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awlock,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,

    // LLR stream
    input  logic          [AxiDataW-1:0] s_axis_llr_tdata,
    input  logic          [AxiStrbW-1:0] s_axis_llr_tkeep,
    input  logic                         s_axis_llr_tlast,
    input  gsk_llr_user_t                s_axis_llr_tuser,
    input  logic                         s_axis_llr_tvalid,
    output logic                         s_axis_llr_tready,

    // Codeword stream
    output logic [  CwDataW-1:0] m_axis_cw_tdata,
    output logic [CwDataW/8-1:0] m_axis_cw_tkeep,
    output logic                 m_axis_cw_tlast,
    output logic [  CwUserW-1:0] m_axis_cw_tuser,
    output logic                 m_axis_cw_tvalid,
    input  logic                 m_axis_cw_tready,

    output logic [1:0] irq_o
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumRings = gsk_host_pkg::NumRings;
  localparam int unsigned NumSlots = cfg_cce_slots(Cfg);
  localparam int unsigned NumUnitSources = gsk_host_pkg::NumLogSources - 1;
  // Unit log inputs of the host, in the order of gsk_host_pkg::LogSourceIds
  localparam int unsigned LogIngest = 0;
  localparam int unsigned LogRecovery = 1;
  localparam int unsigned LogEncoder = 2;
  localparam int unsigned ScrubIntervalW = 24;
  localparam int unsigned EventBeatsW = 8;  // beat count field of a MALFORMED_CCE log entry
  localparam int unsigned Rows = cfg_chan_rows(Cfg);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned NumJobSlots = gsk_sched_pkg::NumJobSlots;
  localparam int unsigned JobSlotW = gsk_sched_pkg::JobSlotW;
  localparam int unsigned CoreW = cfg_core_w(Cfg);

  // AXI BUNDLES
  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  axi_req_t  axi_req;
  axi_rsp_t  axi_rsp;

  assign axil_req.aw_addr  = s_axil_awaddr;
  assign axil_req.aw_prot  = s_axil_awprot;
  assign axil_req.aw_valid = s_axil_awvalid;
  assign axil_req.w_data   = s_axil_wdata;
  assign axil_req.w_strb   = s_axil_wstrb;
  assign axil_req.w_valid  = s_axil_wvalid;
  assign axil_req.b_ready  = s_axil_bready;
  assign axil_req.ar_addr  = s_axil_araddr;
  assign axil_req.ar_prot  = s_axil_arprot;
  assign axil_req.ar_valid = s_axil_arvalid;
  assign axil_req.r_ready  = s_axil_rready;
  assign s_axil_awready    = axil_rsp.aw_ready;
  assign s_axil_wready     = axil_rsp.w_ready;
  assign s_axil_bresp      = axil_rsp.b_resp;
  assign s_axil_bvalid     = axil_rsp.b_valid;
  assign s_axil_arready    = axil_rsp.ar_ready;
  assign s_axil_rdata      = axil_rsp.r_data;
  assign s_axil_rresp      = axil_rsp.r_resp;
  assign s_axil_rvalid     = axil_rsp.r_valid;

  assign m_axi_awid        = axi_req.aw.id;
  assign m_axi_awaddr      = axi_req.aw.addr;
  assign m_axi_awlen       = axi_req.aw.len;
  assign m_axi_awsize      = axi_req.aw.size;
  assign m_axi_awburst     = axi_req.aw.burst;
  assign m_axi_awlock      = 1'b0;
  assign m_axi_awcache     = axi_req.aw.cache;
  assign m_axi_awprot      = axi_req.aw.prot;
  assign m_axi_awvalid     = axi_req.aw_valid;
  assign m_axi_wdata       = axi_req.w.data;
  assign m_axi_wstrb       = axi_req.w.strb;
  assign m_axi_wlast       = axi_req.w.last;
  assign m_axi_wvalid      = axi_req.w_valid;
  assign m_axi_bready      = axi_req.b_ready;
  assign m_axi_arid        = axi_req.ar.id;
  assign m_axi_araddr      = axi_req.ar.addr;
  assign m_axi_arlen       = axi_req.ar.len;
  assign m_axi_arsize      = axi_req.ar.size;
  assign m_axi_arburst     = axi_req.ar.burst;
  assign m_axi_arlock      = 1'b0;
  assign m_axi_arcache     = axi_req.ar.cache;
  assign m_axi_arprot      = axi_req.ar.prot;
  assign m_axi_arvalid     = axi_req.ar_valid;
  assign m_axi_rready      = axi_req.r_ready;

  assign axi_rsp.aw_ready  = m_axi_awready;
  assign axi_rsp.w_ready   = m_axi_wready;
  assign axi_rsp.b.id      = m_axi_bid;
  assign axi_rsp.b.resp    = m_axi_bresp;
  assign axi_rsp.b_valid   = m_axi_bvalid;
  assign axi_rsp.ar_ready  = m_axi_arready;
  assign axi_rsp.r.id      = m_axi_rid;
  assign axi_rsp.r.data    = m_axi_rdata;
  assign axi_rsp.r.resp    = m_axi_rresp;
  assign axi_rsp.r.last    = m_axi_rlast;
  assign axi_rsp.r_valid   = m_axi_rvalid;

  // ENGINE RESET AND ISOLATION
  // The host's soft-reset sequencer registers the clamp. Every engine output towards the
  // live units is gated with it, and so is the matching ready, so no transfer is seen on
  // one side only.
  logic clamp;
  logic engine_rst_n;
  logic occasion_advance;

  // HOST INTERFACE
  dma_req_t dma_req[NumDmaClients];
  dma_rsp_t dma_rsp[NumDmaClients];
  dec_job_t host_job[NumRings];
  logic [NumRings-1:0] host_job_valid;
  logic [NumRings-1:0] host_job_ready;
  gsk_host_pkg::gsk_enc_job_t enc_job;
  logic enc_job_valid;
  logic enc_job_ready;
  cand_rec_t cand_rec;
  logic cand_rec_valid;
  logic cand_rec_ready;
  gsk_host_pkg::gsk_job_done_t job_done;
  logic job_done_valid;
  logic job_done_ready;
  gsk_host_pkg::gsk_job_done_t host_done;
  logic host_done_valid;
  logic [NumRings-1:0] ring_abort;
  logic [NumRings-1:0] abort_start;
  logic [NumRings-1:0] held_valid;
  logic [NumRings-1:0][RegionW-1:0] held_region;
  logic [NumRings-1:0][OccW-1:0] held_occasion;
  gsk_region_cfg_t [NumRegions-1:0] region_cfg;
  logic [NumRegions-1:0][NumRings-1:0] region_ring_mask;
  logic [NumRegions-1:0] region_legal;
  logic [NumRegions-1:0] region_overlap;
  logic [NumRegions-1:0] force_release;
  logic [NumRegions-1:0][OccW-1:0] occasion_packed;
  logic buffer_ready;
  gsk_stream_hold_e stream_hold;
  gsk_llr_user_t stream_hold_user;
  logic scrub_enable;
  logic [ScrubIntervalW-1:0] scrub_interval;
  logic watchdog_enable;
  logic [31:0] watchdog_limit;
  gsk_host_pkg::gsk_ecc_inject_t ecc_inject;
  logic ecc_inject_done;
  gsk_host_pkg::gsk_parity_inject_t parity_inject;
  logic parity_inject_done;
  logic ecc_corrected;
  logic ecc_uncorrectable;
  logic [cfg_buf_addr_w(Cfg)-1:0] ecc_uncorrectable_addr;
  logic malformed;
  logic stale;
  logic scrub_pass;
  gsk_host_pkg::gsk_log_event_t [NumUnitSources-1:0] log_event;
  logic [NumUnitSources-1:0] log_valid;
  logic [NumUnitSources-1:0] log_ready;

  gsk_host #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .dma_req_t (dma_req_t),
      .dma_rsp_t (dma_rsp_t),
      .dec_job_t (dec_job_t),
      .cand_rec_t(cand_rec_t)
  ) u_host (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .axil_req_i          (axil_req),
      .axil_rsp_o          (axil_rsp),
      .dma_req_o           (dma_req[DmaClientHost]),
      .dma_rsp_i           (dma_rsp[DmaClientHost]),
      .dec_job_o           (host_job),
      .dec_job_valid_o     (host_job_valid),
      .dec_job_ready_i     (host_job_ready),
      .enc_job_o           (enc_job),
      .enc_job_valid_o     (enc_job_valid),
      .enc_job_ready_i     (enc_job_ready && !clamp),
      .cand_rec_i          (cand_rec),
      .cand_rec_valid_i    (cand_rec_valid && !clamp),
      .cand_rec_ready_o    (cand_rec_ready),
      .job_done_i          (host_done),
      .job_done_valid_i    (host_done_valid && !clamp),
      .job_done_ready_o    (job_done_ready),
      .ring_abort_o        (ring_abort),
      .abort_start_o       (abort_start),
      .held_valid_o        (held_valid),
      .held_region_o       (held_region),
      .held_occasion_o     (held_occasion),
      .engine_clamp_o      (clamp),
      .engine_rst_no       (engine_rst_n),
      .occasion_advance_o  (occasion_advance),
      .region_cfg_o        (region_cfg),
      .region_ring_mask_o  (region_ring_mask),
      .region_legal_o      (region_legal),
      .region_overlap_o    (region_overlap),
      .force_release_o     (force_release),
      .occasion_i          (occasion_packed),
      .buffer_init_busy_i  (!buffer_ready),
      .stream_hold_i       (stream_hold),
      .stream_hold_user_i  (stream_hold_user),
      .scrub_enable_o      (scrub_enable),
      .scrub_interval_o    (scrub_interval),
      .watchdog_enable_o   (watchdog_enable),
      .watchdog_limit_o    (watchdog_limit),
      .ecc_inject_o        (ecc_inject),
      .ecc_inject_done_i   (ecc_inject_done),
      .parity_inject_o     (parity_inject),
      .parity_inject_done_i(parity_inject_done),
      .ecc_corrected_i     (ecc_corrected && !clamp),
      .ecc_uncorrectable_i (ecc_uncorrectable && !clamp),
      .malformed_cce_i     (malformed && !clamp),
      .stale_cce_i         (stale && !clamp),
      .scrub_pass_i        (scrub_pass && !clamp),
      .log_event_i         (log_event),
      .log_valid_i         (log_valid),
      .log_ready_o         (log_ready),
      .irq_o               (irq_o)
  );

  // ENCODER
  // The encoder sits in the engine reset, its output stage in the block reset.
  gsk_enc_pkg::gsk_enc_done_t   enc_done;
  logic                         enc_done_valid;
  logic                         enc_done_ready;
  gsk_host_pkg::gsk_log_event_t enc_log;
  logic                         enc_log_valid;
  gsk_enc_pkg::gsk_cw_beat_t    cw_beat;

  gsk_enc #(
      .Cfg      (Cfg),
      .dma_req_t(dma_req_t),
      .dma_rsp_t(dma_rsp_t)
  ) u_enc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .engine_rst_ni(engine_rst_n),
      .isolate_i    (clamp),
      .job_i        (enc_job),
      .job_valid_i  (enc_job_valid && !clamp),
      .job_ready_o  (enc_job_ready),
      .ring_abort_i (ring_abort),
      .dma_req_o    (dma_req[DmaClientEncoder]),
      .dma_rsp_i    (dma_rsp[DmaClientEncoder]),
      .done_o       (enc_done),
      .done_valid_o (enc_done_valid),
      .done_ready_i (enc_done_ready),
      .log_o        (enc_log),
      .log_valid_o  (enc_log_valid),
      .log_ready_i  (log_ready[LogEncoder] && !clamp),
      .cw_o         (cw_beat),
      .cw_valid_o   (m_axis_cw_tvalid),
      .cw_ready_i   (m_axis_cw_tready)
  );

  assign m_axis_cw_tdata = cw_beat.data;
  assign m_axis_cw_tkeep = cw_beat.keep;
  assign m_axis_cw_tlast = cw_beat.last;
  assign m_axis_cw_tuser = {cw_beat.aborted, cw_beat.tag};
  assign log_event[LogEncoder] = enc_log;
  assign log_valid[LogEncoder] = enc_log_valid && !clamp;

  // JOB COMPLETIONS
  // The scheduler and the encoder share the tracker's completion port, the scheduler first.
  always_comb begin
    host_done       = job_done;
    host_done_valid = job_done_valid || enc_done_valid;
    if (!job_done_valid) begin
      host_done.ring   = enc_done.ring;
      host_done.seq    = enc_done.seq;
      host_done.status = enc_done.status;
      host_done.info   = enc_done.cycles;
    end
  end

  assign enc_done_ready = job_done_ready && !clamp && !job_done_valid;

  // DMA ENGINE
  gsk_dma #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .dma_req_t(dma_req_t),
      .dma_rsp_t(dma_rsp_t)
  ) u_dma (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dma_req_i(dma_req),
      .dma_rsp_o(dma_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  // OCCASION COUNTERS
  // The counters live on the block reset. The engine reset moves every region on instead of
  // clearing it, and the scheduler holds its releases while the clamp is up.
  logic [      OccW-1:0] occasion      [NumRegions];
  logic [   OccTagW-1:0] occasion_tag  [NumRegions];
  logic [NumRegions-1:0] occasion_step;
  logic [NumRegions-1:0] release_req;

  gsk_occasions u_occasions (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .release_i (release_req),
      .force_i   (force_release),
      .advance_i (occasion_advance),
      .step_o    (occasion_step),
      .occasion_o(occasion)
  );

  // LLR INGEST AND CANDIDATE BUFFER
  gsk_region_cfg_t                   region_cfg_list  [NumRegions];
  logic            [   NumSlots-1:0] slot_valid;
  logic                              buf_req_valid;
  logic                              buf_req_ready;
  buf_req_t                          buf_req;
  logic                              gather_req_valid;
  logic                              gather_req_ready;
  buf_req_t                          gather_req;
  logic                              buf_rsp_valid;
  buf_rsp_t                          buf_rsp;
  logic                              malformed_event;
  logic                              stale_event;
  gsk_llr_user_t                     ingest_user;
  logic            [EventBeatsW-1:0] ingest_beats;

  for (genvar r = 0; r < NumRegions; r++) begin : gen_region
    assign region_cfg_list[r] = region_cfg[r];
    assign occasion_packed[r] = occasion[r];
    assign occasion_tag[r]    = occasion[r][OccTagW-1:0];
  end

  // The host keeps the event counters and logs the first beat's tuser, so the buffer's own
  // counts and the decoded event fields are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  gsk_cand_buf #(
      .Cfg           (Cfg),
      .buf_req_t     (buf_req_t),
      .buf_rsp_t     (buf_rsp_t),
      .ScrubIntervalW(ScrubIntervalW),
      .BeatCountW    (EventBeatsW)
  ) u_cand_buf (
      .clk_i                (clk_i),
      .rst_ni               (engine_rst_n),
      .port_rst_ni          (rst_ni),
      .s_axis_llr_tvalid_i  (s_axis_llr_tvalid),
      .s_axis_llr_tready_o  (s_axis_llr_tready),
      .s_axis_llr_tdata_i   (s_axis_llr_tdata),
      .s_axis_llr_tkeep_i   (s_axis_llr_tkeep),
      .s_axis_llr_tlast_i   (s_axis_llr_tlast),
      .s_axis_llr_tuser_i   (s_axis_llr_tuser),
      .region_cfg_i         (region_cfg_list),
      .region_legal_i       (region_legal),
      .occasion_tag_i       (occasion_tag),
      .occasion_step_i      (occasion_step),
      .slot_valid_o         (slot_valid),
      .freeze_i             (clamp),
      .freeze_next_i        (occasion_advance),
      .hold_reason_o        (stream_hold),
      .hold_user_o          (stream_hold_user),
      .buf_req_valid_i      (buf_req_valid),
      .buf_req_ready_o      (buf_req_ready),
      .buf_req_i            (buf_req),
      .buf_rsp_valid_o      (buf_rsp_valid),
      .buf_rsp_o            (buf_rsp),
      .scrub_enable_i       (scrub_enable),
      .scrub_interval_i     (scrub_interval),
      .ecc_inject_single_i  (ecc_inject.flip_one && !clamp),
      .ecc_inject_double_i  (ecc_inject.flip_two && !clamp),
      .ecc_inject_bit_i     (ecc_inject.bit_index),
      .ecc_inject_done_o    (ecc_inject_done),
      .ready_o              (buffer_ready),
      .corrected_o          (ecc_corrected),
      .uncorrectable_o      (ecc_uncorrectable),
      .uncorrectable_addr_o (ecc_uncorrectable_addr),
      .scrub_wrap_o         (scrub_pass),
      .malformed_o          (malformed_event),
      .malformed_region_o   (),
      .malformed_cce_o      (),
      .malformed_reason_o   (),
      .stale_o              (stale_event),
      .stale_region_o       (),
      .event_user_o         (ingest_user),
      .event_beats_o        (ingest_beats),
      .corrected_count_o    (),
      .uncorrectable_count_o(),
      .malformed_count_o    (),
      .stale_count_o        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign malformed = malformed_event;
  assign stale = stale_event;

  // INGEST LOG EVENTS
  // A CCE event and an uncorrectable read can meet in one cycle, and a host event takes the
  // log first, so each kind waits in its own queue. CCE events go first.
  // The queues sit on the block reset and only their inputs are clamped, so an event taken
  // before edge 1 of the engine soft reset is still logged, as it is counted.
  gsk_host_pkg::gsk_log_event_t cce_event;
  gsk_host_pkg::gsk_log_event_t ecc_event;
  gsk_host_pkg::gsk_log_event_t cce_event_head;
  gsk_host_pkg::gsk_log_event_t ecc_event_head;
  logic                         cce_event_push;
  logic                         ecc_event_push;
  logic                         cce_event_room;
  logic                         ecc_event_room;
  logic                         cce_event_valid;
  logic                         ecc_event_valid;

  always_comb begin
    cce_event = '0;
    ecc_event = '0;
    if (malformed_event) begin
      cce_event.code = gsk_host_pkg::LogMalformedCce;
      cce_event.info = 32'({ingest_beats, ingest_user});
    end else begin
      cce_event.code = gsk_host_pkg::LogStaleCce;
      cce_event.info = 32'(ingest_user);
    end
    ecc_event.code = gsk_host_pkg::LogEccUncorrectable;
    ecc_event.info = 32'(ecc_uncorrectable_addr);
  end

  assign cce_event_push = (malformed_event || stale_event) && !clamp;
  assign ecc_event_push = ecc_uncorrectable && !clamp;

  // The queue fill counts are not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  gsk_fifo #(
      .data_t(gsk_host_pkg::gsk_log_event_t),
      .Depth (2)
  ) u_cce_events (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cce_event_push),
      .in_ready_o (cce_event_room),
      .in_data_i  (cce_event),
      .out_valid_o(cce_event_valid),
      .out_ready_i(log_ready[LogIngest]),
      .out_data_o (cce_event_head),
      .count_o    ()
  );

  gsk_fifo #(
      .data_t(gsk_host_pkg::gsk_log_event_t),
      .Depth (4)
  ) u_ecc_events (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ecc_event_push),
      .in_ready_o (ecc_event_room),
      .in_data_i  (ecc_event),
      .out_valid_o(ecc_event_valid),
      .out_ready_i(log_ready[LogIngest] && !cce_event_valid),
      .out_data_o (ecc_event_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign log_valid[LogIngest] = cce_event_valid || ecc_event_valid;
  assign log_event[LogIngest] = cce_event_valid ? cce_event_head : ecc_event_head;

  // SCHEDULER
  logic                                         job_valid       [   NumRings];
  logic                                         job_ready       [   NumRings];
  dec_job_t                                     job_list        [   NumRings];
  logic         [                 NumCores-1:0] task_valid;
  logic         [                 NumCores-1:0] task_ready;
  task_t                                        task_list       [   NumCores];
  logic         [                 NumCores-1:0] cancel_valid;
  logic         [                 TaskTagW-1:0] cancel_tag      [   NumCores];
  logic         [                 NumCores-1:0] result_valid;
  logic         [                 NumCores-1:0] result_ready;
  task_result_t                                 result_list     [   NumCores];
  logic                                         plan_req_valid;
  logic                                         plan_req_ready;
  plan_req_t                                    plan_req;
  logic                                         plan_done;
  logic                                         rr_req_valid;
  logic                                         rr_req_ready;
  rr_req_t                                      rr_req;
  logic                                         rr_done_valid;
  rr_rsp_t                                      rr_done;
  logic         [                 NumRings-1:0] flush;
  logic         [              NumJobSlots-1:0] watchdog;
  logic         [              NumJobSlots-1:0] job_active;
  logic         [              NumJobSlots-1:0] job_tasks;
  logic         [                     SeqW-1:0] job_seq         [NumJobSlots];
  logic                                         parity_valid;
  logic         [                    CoreW-1:0] parity_core;
  logic         [                 JobSlotW-1:0] parity_job;
  logic         [gsk_sched_pkg::JobStatusW-1:0] job_done_status;

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring
    assign job_valid[r] = host_job_valid[r] && !clamp;
    assign job_list[r] = host_job[r];
    assign host_job_ready[r] = job_ready[r] && !clamp;
  end

  gsk_sched #(
      .Cfg          (Cfg),
      .job_t        (dec_job_t),
      .cand_rec_t   (cand_rec_t),
      .task_t       (task_t),
      .task_result_t(task_result_t),
      .rr_req_t     (rr_req_t),
      .rr_rsp_t     (rr_rsp_t),
      .plan_req_t   (plan_req_t)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (engine_rst_n),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job_list),
      .cand_rec_valid_o (cand_rec_valid),
      .cand_rec_ready_i (cand_rec_ready && !clamp),
      .cand_rec_o       (cand_rec),
      .job_done_valid_o (job_done_valid),
      .job_done_ready_i (job_done_ready && !clamp),
      .job_done_ring_o  (job_done.ring),
      .job_done_seq_o   (job_done.seq),
      .job_done_status_o(job_done_status),
      .region_cfg_i     (region_cfg_list),
      .region_overlap_i (region_overlap),
      .ring_mask_i      (region_ring_mask),
      .occasion_i       (occasion),
      .slot_valid_i     (slot_valid),
      .release_o        (release_req),
      .held_valid_i     (held_valid),
      .held_region_i    (held_region),
      .held_occasion_i  (held_occasion),
      .task_valid_o     (task_valid),
      .task_ready_i     (task_ready),
      .task_o           (task_list),
      .cancel_valid_o   (cancel_valid),
      .cancel_tag_o     (cancel_tag),
      .result_valid_i   (result_valid),
      .result_ready_o   (result_ready),
      .result_i         (result_list),
      .plan_req_valid_o (plan_req_valid),
      .plan_req_ready_i (plan_req_ready),
      .plan_req_o       (plan_req),
      .plan_done_i      (plan_done),
      .rr_req_valid_o   (rr_req_valid),
      .rr_req_ready_i   (rr_req_ready),
      .rr_req_o         (rr_req),
      .rr_done_valid_i  (rr_done_valid),
      .rr_done_i        (rr_done),
      .flush_i          (flush),
      .ring_abort_i     (ring_abort),
      .abort_start_i    (abort_start),
      .watchdog_i       (watchdog),
      .isolate_i        (clamp),
      .job_active_o     (job_active),
      .job_tasks_o      (job_tasks),
      .job_seq_o        (job_seq),
      .parity_valid_o   (parity_valid),
      .parity_core_o    (parity_core),
      .parity_job_o     (parity_job)
  );

  assign job_done.status = job_done_status;
  assign job_done.info   = '0;


  // ERROR AND RECOVERY CONTROLLER
  logic [MaxCores-1:0] parity_inject_core;

  gsk_err_ctrl #(
      .Cfg(Cfg)
  ) u_err_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .watchdog_enable_i   (watchdog_enable),
      .watchdog_limit_i    (watchdog_limit),
      .parity_inject_i     (parity_inject),
      .parity_inject_done_o(parity_inject_done),
      .abort_i             (ring_abort),
      .isolate_i           (clamp),
      .parity_inject_o     (parity_inject_core),
      .job_active_i        (job_active),
      .job_tasks_i         (job_tasks),
      .job_seq_i           (job_seq),
      .watchdog_o          (watchdog),
      .flush_o             (flush),
      .parity_valid_i      (parity_valid),
      .parity_core_i       (parity_core),
      .parity_job_i        (parity_job),
      .log_valid_o         (log_valid[LogRecovery]),
      .log_ready_i         (log_ready[LogRecovery]),
      .log_o               (log_event[LogRecovery])
  );

  // PLANNER
  logic     [MaxCores-1:0] plan_wr_valid;
  plan_wr_t                plan_wr;
  logic                    plan_error;

  gsk_planner #(
      .Cfg       (Cfg),
      .plan_req_t(plan_req_t),
      .plan_wr_t (plan_wr_t)
  ) u_planner (
      .clk_i          (clk_i),
      .rst_ni         (engine_rst_n),
      .req_valid_i    (plan_req_valid),
      .req_ready_o    (plan_req_ready),
      .req_i          (plan_req),
      .plan_wr_valid_o(plan_wr_valid),
      .plan_wr_o      (plan_wr),
      .done_valid_o   (plan_done),
      .error_o        (plan_error)
  );

  // RATE RECOVERY
  logic [   MaxCores-1:0]              chan_wr_valid;
  logic                                chan_wr_slot;
  logic [       RowW-1:0]              chan_wr_row;
  logic [2*Cfg.NumPe-1:0][RecLlrW-1:0] chan_wr_data;

  gsk_rate_recovery #(
      .Cfg      (Cfg),
      .rr_req_t (rr_req_t),
      .rr_rsp_t (rr_rsp_t),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_rate_recovery (
      .clk_i          (clk_i),
      .rst_ni         (engine_rst_n),
      .req_valid_i    (rr_req_valid),
      .req_ready_o    (rr_req_ready),
      .req_i          (rr_req),
      .buf_req_valid_o(gather_req_valid),
      .buf_req_ready_i(gather_req_ready),
      .buf_req_o      (gather_req),
      .buf_rsp_valid_i(buf_rsp_valid),
      .buf_rsp_i      (buf_rsp),
      .chan_wr_valid_o(chan_wr_valid),
      .chan_wr_slot_o (chan_wr_slot),
      .chan_wr_row_o  (chan_wr_row),
      .chan_wr_data_o (chan_wr_data),
      .done_valid_o   (rr_done_valid),
      .done_o         (rr_done)
  );

  // The buffer grant and the next gather address would form one combinational loop
  // through both units, so the read requests pass a register slice.
  gsk_skid #(
      .data_t(buf_req_t)
  ) u_gather_slice (
      .clk_i      (clk_i),
      .rst_ni     (engine_rst_n),
      .in_valid_i (gather_req_valid),
      .in_ready_o (gather_req_ready),
      .in_data_i  (gather_req),
      .out_valid_o(buf_req_valid),
      .out_ready_i(buf_req_ready),
      .out_data_o (buf_req)
  );

  // DECODER CORES
  for (genvar c = 0; c < NumCores; c++) begin : gen_core
    // The scheduler tracks what each core holds, so the busy flag is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    logic core_busy;
    /* verilator lint_on UNUSEDSIGNAL */

    gsk_core #(
        .Cfg      (Cfg),
        .task_t   (task_t),
        .result_t (task_result_t),
        .plan_wr_t(plan_wr_t)
    ) u_core (
        .clk_i          (clk_i),
        .rst_ni         (engine_rst_n),
        .task_valid_i   (task_valid[c]),
        .task_ready_o   (task_ready[c]),
        .task_i         (task_list[c]),
        .cancel_valid_i (cancel_valid[c]),
        .cancel_tag_i   (cancel_tag[c]),
        .result_valid_o (result_valid[c]),
        .result_ready_i (result_ready[c]),
        .result_o       (result_list[c]),
        .plan_wr_valid_i(plan_wr_valid[c]),
        .plan_wr_i      (plan_wr),
        .chan_wr_valid_i(chan_wr_valid[c]),
        .chan_wr_slot_i (chan_wr_slot),
        .chan_wr_row_i  (chan_wr_row),
        .chan_wr_data_i (chan_wr_data),
        .parity_inject_i(parity_inject_core[c]),
        .busy_o         (core_busy)
    );
  end

  // Write ports of core slots that do not exist in a one-core build, and the busy flags,
  // which the scheduler tracks itself.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MaxCores-1:0] unused_core_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_core_bits = plan_wr_valid | chan_wr_valid | parity_inject_core;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The engine reset leaves a synchronizer, which keeps a random start value up to the first
  // edge, so the block reset disables these checks as well.
  planner_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !engine_rst_n) !plan_error);

  cce_events_fit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !engine_rst_n) cce_event_push |-> cce_event_room);

  ecc_events_fit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !engine_rst_n) ecc_event_push |-> ecc_event_room);

  // The clamp withdraws a waiting beat from the ingest, so the stream's stability is checked
  // at the port rather than at the ingest.
  llr_stream_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_llr_tvalid && !s_axis_llr_tready |=> s_axis_llr_tvalid && $stable(
      {s_axis_llr_tdata, s_axis_llr_tkeep, s_axis_llr_tlast, s_axis_llr_tuser}
  ));

  clamp_holds_engine_ports_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clamp |-> !s_axis_llr_tready && (host_job_ready == '0));

  // The release decided in the cycle of the advance meets the advanced counter and is dropped.
  no_release_while_clamped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clamp |-> release_req == '0);
`endif

endmodule
