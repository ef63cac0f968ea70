// Host interface: registers, job rings, descriptor validation, job tracker and error log.
module gsk_host #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type axil_req_t = gsk_pkg::gsk_axil_req_t,
    parameter type axil_rsp_t = gsk_pkg::gsk_axil_rsp_t,
    parameter type dma_req_t = gsk_pkg::gsk_dma_req_t,
    parameter type dma_rsp_t = gsk_pkg::gsk_dma_rsp_t,
    parameter type dec_job_t = gsk_pkg::gsk_dec_job_t,
    parameter type enc_job_t = gsk_host_pkg::gsk_enc_job_t,
    parameter type cand_rec_t = gsk_pkg::gsk_cand_rec_t,
    parameter type job_done_t = gsk_host_pkg::gsk_job_done_t,
    localparam int unsigned NumRings = gsk_host_pkg::NumRings,
    localparam int unsigned NumRegions = gsk_pkg::NumRegions,
    localparam int unsigned NumUnitSources = gsk_host_pkg::NumLogSources - 1,
    localparam int unsigned OccW = gsk_pkg::OccW
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // registers
    input  axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,

    // DMA client
    output dma_req_t dma_req_o,
    input  dma_rsp_t dma_rsp_i,

    // scheduler
    output dec_job_t                 dec_job_o       [NumRings],
    output logic      [NumRings-1:0] dec_job_valid_o,
    input  logic      [NumRings-1:0] dec_job_ready_i,
    output enc_job_t                 enc_job_o,
    output logic                     enc_job_valid_o,
    input  logic                     enc_job_ready_i,
    input  cand_rec_t                cand_rec_i,
    input  logic                     cand_rec_valid_i,
    output logic                     cand_rec_ready_o,
    input  job_done_t                job_done_i,
    input  logic                     job_done_valid_i,
    output logic                     job_done_ready_o,
    output logic      [NumRings-1:0] ring_abort_o,
    output logic      [NumRings-1:0] abort_start_o,

    // accepted decode jobs not yet taken by the scheduler
    output logic [NumRings-1:0]                       held_valid_o,
    output logic [NumRings-1:0][gsk_pkg::RegionW-1:0] held_region_o,
    output logic [NumRings-1:0][            OccW-1:0] held_occasion_o,

    // engine soft reset
    output logic engine_clamp_o,
    output logic engine_rst_no,
    output logic occasion_advance_o,

    // regions and ingest
    output gsk_pkg::gsk_region_cfg_t [NumRegions-1:0]               region_cfg_o,
    output logic                     [NumRegions-1:0][NumRings-1:0] region_ring_mask_o,
    output logic                     [NumRegions-1:0]               region_legal_o,
    output logic                     [NumRegions-1:0]               region_overlap_o,
    output logic                     [NumRegions-1:0]               force_release_o,
    input  logic                     [NumRegions-1:0][    OccW-1:0] occasion_i,
    input  logic                                                    buffer_init_busy_i,

    // stream hold status
    input gsk_pkg::gsk_stream_hold_e stream_hold_i,
    input gsk_pkg::gsk_llr_user_t stream_hold_user_i,

    // control
    output logic                                    scrub_enable_o,
    output logic                             [23:0] scrub_interval_o,
    output logic                                    watchdog_enable_o,
    output logic                             [31:0] watchdog_limit_o,
    output gsk_host_pkg::gsk_ecc_inject_t           ecc_inject_o,
    input  logic                                    ecc_inject_done_i,
    output gsk_host_pkg::gsk_parity_inject_t        parity_inject_o,
    input  logic                                    parity_inject_done_i,

    // counted events
    input logic ecc_corrected_i,
    input logic ecc_uncorrectable_i,
    input logic malformed_cce_i,
    input logic stale_cce_i,
    input logic scrub_pass_i,

    // error log, sources 1 and up
    input  gsk_host_pkg::gsk_log_event_t [NumUnitSources-1:0] log_event_i,
    input  logic                         [NumUnitSources-1:0] log_valid_i,
    output logic                         [NumUnitSources-1:0] log_ready_o,

    output logic [NumRings-1:0] irq_o
);

  import gsk_host_pkg::*;

  localparam int unsigned AddrW = gsk_pkg::AxilAddrW;
  localparam int unsigned DataW = gsk_pkg::AxilDataW;
  localparam int unsigned BaseW = gsk_pkg::AxiAddrW;
  localparam int unsigned SeqW = gsk_pkg::SeqW;
  localparam int unsigned LogCountW = $clog2(LogDepth + 1);

  // REGISTER BUS
  logic               wr_valid;
  logic [  AddrW-1:0] wr_addr;
  logic [  DataW-1:0] wr_data;
  logic [DataW/8-1:0] wr_strb;
  logic               wr_hit;
  logic [  AddrW-1:0] rd_addr;
  logic [  DataW-1:0] rd_data;
  logic               rd_hit;
  logic               regs_wr_hit;
  logic [  DataW-1:0] regs_rd_data;
  logic               regs_rd_hit;
  logic               regions_wr_hit;
  logic [  DataW-1:0] regions_rd_data;
  logic               regions_rd_hit;

  // Each register module reads zero away from its own addresses.
  assign wr_hit  = regs_wr_hit || regions_wr_hit;
  assign rd_hit  = regs_rd_hit || regions_rd_hit;
  assign rd_data = regs_rd_data | regions_rd_data;

  gsk_host_axil #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_axil (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .axil_req_i(axil_req_i),
      .axil_rsp_o(axil_rsp_o),
      .wr_valid_o(wr_valid),
      .wr_addr_o (wr_addr),
      .wr_data_o (wr_data),
      .wr_strb_o (wr_strb),
      .wr_hit_i  (wr_hit),
      .rd_addr_o (rd_addr),
      .rd_data_i (rd_data),
      .rd_hit_i  (rd_hit)
  );

  // RING STATE
  logic                     [  NumRings-1:0][      BaseW-1:0] desc_base;
  logic                     [  NumRings-1:0][  RingLog2W-1:0] desc_log2;
  logic                     [  NumRings-1:0][   RingIdxW-1:0] desc_prod;
  logic                     [  NumRings-1:0][   RingIdxW-1:0] desc_cons;
  logic                     [  NumRings-1:0][      BaseW-1:0] cpl_base;
  logic                     [  NumRings-1:0][  RingLog2W-1:0] cpl_log2;
  logic                     [  NumRings-1:0][   RingIdxW-1:0] cpl_prod;
  logic                     [  NumRings-1:0][   RingIdxW-1:0] cpl_cons;
  logic                     [  NumRings-1:0]                  enable;
  logic                     [  NumRings-1:0]                  aborting;
  logic                     [  NumRings-1:0]                  abort_start;
  logic                     [  NumRings-1:0]                  desc_cons_inc;
  logic                     [  NumRings-1:0]                  cpl_prod_inc;
  logic                     [  NumRings-1:0]                  fatal_set;
  logic                     [  NumRings-1:0]                  drain_done;
  logic                     [  NumRings-1:0]                  fetch_active;
  logic                     [  NumRings-1:0]                  fetch_pending;
  logic                     [  NumRings-1:0][  InFlightW-1:0] in_flight;
  logic                     [  NumRings-1:0][       SeqW-1:0] next_seq;
  logic                     [  NumRings-1:0][JobsPerRing-1:0] entry_live;

  logic                                                       engine_start;
  logic                                                       engine_busy;
  logic                                                       clamp;
  logic                     [NumRegions-1:0]                  region_legal;
  logic                     [NumRegions-1:0]                  region_overlap;
  logic                     [NumRegions-1:0][   NumRings-1:0] region_ring_mask;
  gsk_pkg::gsk_region_cfg_t [NumRegions-1:0]                  region_cfg;
  logic                                                       job_record;
  logic                                                       cand_record;
  gsk_log_entry_t                                             log_head;
  logic                     [ LogCountW-1:0]                  log_count;
  logic                                                       log_overflow;
  logic                                                       log_pop;
  logic                                                       log_overflow_clear;

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_drain
    assign drain_done[ring] = aborting[ring] && (in_flight[ring] == '0) && !fetch_active[ring];
  end

  assign ring_abort_o       = aborting;
  assign abort_start_o      = abort_start;
  assign engine_clamp_o     = clamp;
  assign region_cfg_o       = region_cfg;
  assign region_ring_mask_o = region_ring_mask;
  assign region_legal_o     = region_legal;
  assign region_overlap_o   = region_overlap;

  gsk_host_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .wr_valid_i          (wr_valid),
      .wr_addr_i           (wr_addr),
      .wr_data_i           (wr_data),
      .wr_strb_i           (wr_strb),
      .wr_hit_o            (regs_wr_hit),
      .rd_addr_i           (rd_addr),
      .rd_data_o           (regs_rd_data),
      .rd_hit_o            (regs_rd_hit),
      .scrub_enable_o      (scrub_enable_o),
      .watchdog_enable_o   (watchdog_enable_o),
      .watchdog_limit_o    (watchdog_limit_o),
      .scrub_interval_o    (scrub_interval_o),
      .ecc_inject_o        (ecc_inject_o),
      .ecc_inject_done_i   (ecc_inject_done_i),
      .parity_inject_o     (parity_inject_o),
      .parity_inject_done_i(parity_inject_done_i),
      .engine_reset_start_o(engine_start),
      .engine_reset_busy_i (engine_busy),
      .buffer_init_busy_i  (buffer_init_busy_i),
      .stream_hold_i       (stream_hold_i),
      .stream_hold_user_i  (stream_hold_user_i),
      .irq_o               (irq_o),
      .desc_base_o         (desc_base),
      .desc_log2_o         (desc_log2),
      .desc_prod_o         (desc_prod),
      .desc_cons_o         (desc_cons),
      .cpl_base_o          (cpl_base),
      .cpl_log2_o          (cpl_log2),
      .cpl_prod_o          (cpl_prod),
      .cpl_cons_o          (cpl_cons),
      .enable_o            (enable),
      .aborting_o          (aborting),
      .abort_start_o       (abort_start),
      .desc_cons_inc_i     (desc_cons_inc),
      .cpl_prod_inc_i      (cpl_prod_inc),
      .fatal_set_i         (fatal_set),
      .drain_done_i        (drain_done),
      .fetch_pending_i     (fetch_pending),
      .in_flight_i         (in_flight),
      .next_seq_i          (next_seq),
      .ecc_corrected_i     (ecc_corrected_i),
      .ecc_uncorrectable_i (ecc_uncorrectable_i),
      .malformed_cce_i     (malformed_cce_i),
      .stale_cce_i         (stale_cce_i),
      .job_record_i        (job_record),
      .cand_record_i       (cand_record),
      .scrub_pass_i        (scrub_pass_i),
      .log_head_i          (log_head),
      .log_count_i         (log_count),
      .log_overflow_i      (log_overflow),
      .log_pop_o           (log_pop),
      .log_overflow_clear_o(log_overflow_clear)
  );

  // REGIONS
  gsk_host_regions #(
      .Cfg(Cfg)
  ) u_regions (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_valid_i        (wr_valid),
      .wr_addr_i         (wr_addr),
      .wr_data_i         (wr_data),
      .wr_strb_i         (wr_strb),
      .wr_hit_o          (regions_wr_hit),
      .rd_addr_i         (rd_addr),
      .rd_data_o         (regions_rd_data),
      .rd_hit_o          (regions_rd_hit),
      .region_cfg_o      (region_cfg),
      .region_legal_o    (region_legal),
      .region_overlap_o  (region_overlap),
      .region_ring_mask_o(region_ring_mask),
      .force_release_o   (force_release_o),
      .occasion_i        (occasion_i)
  );

  // ENGINE SOFT RESET
  gsk_host_srst u_srst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (engine_start),
      .busy_o       (engine_busy),
      .clamp_o      (clamp),
      .advance_o    (occasion_advance_o),
      .engine_rst_no(engine_rst_no)
  );

  // FETCH AND VALIDATION
  logic                                      alloc_valid;
  gsk_alloc_t                                alloc;
  logic                                      resolve_valid;
  gsk_resolve_t                              resolve;
  logic           [NumRings-1:0]             dispatch_valid;
  logic           [NumRings-1:0][EntryW-1:0] dispatch_entry;
  gsk_log_event_t                            read_log;
  logic                                      read_log_valid;

  gsk_host_fetch #(
      .Cfg      (Cfg),
      .dec_job_t(dec_job_t),
      .enc_job_t(enc_job_t)
  ) u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .desc_base_i       (desc_base),
      .desc_log2_i       (desc_log2),
      .desc_prod_i       (desc_prod),
      .desc_cons_i       (desc_cons),
      .enable_i          (enable),
      .aborting_i        (aborting),
      .in_flight_i       (in_flight),
      .next_seq_i        (next_seq),
      .entry_live_i      (entry_live),
      .desc_cons_inc_o   (desc_cons_inc),
      .fetch_active_o    (fetch_active),
      .fetch_pending_o   (fetch_pending),
      .clamp_i           (clamp),
      .region_cfg_i      (region_cfg),
      .region_legal_i    (region_legal),
      .region_ring_mask_i(region_ring_mask),
      .rd_cmd_o          (dma_req_o.rd_cmd),
      .rd_cmd_valid_o    (dma_req_o.rd_cmd_valid),
      .rd_cmd_ready_i    (dma_rsp_i.rd_cmd_ready),
      .rd_data_i         (dma_rsp_i.rd_data),
      .rd_data_valid_i   (dma_rsp_i.rd_data_valid),
      .rd_data_ready_o   (dma_req_o.rd_data_ready),
      .alloc_valid_o     (alloc_valid),
      .alloc_o           (alloc),
      .resolve_valid_o   (resolve_valid),
      .resolve_o         (resolve),
      .dispatch_valid_o  (dispatch_valid),
      .dispatch_entry_o  (dispatch_entry),
      .read_log_o        (read_log),
      .read_log_valid_o  (read_log_valid),
      .held_valid_o      (held_valid_o),
      .held_region_o     (held_region_o),
      .held_occasion_o   (held_occasion_o),
      .dec_job_o         (dec_job_o),
      .dec_job_valid_o   (dec_job_valid_o),
      .dec_job_ready_i   (dec_job_ready_i),
      .enc_job_o         (enc_job_o),
      .enc_job_valid_o   (enc_job_valid_o),
      .enc_job_ready_i   (enc_job_ready_i)
  );

  // TRACKER
  gsk_log_event_t record_log;
  logic           record_log_valid;
  logic           record_log_ready;

  gsk_host_tracker #(
      .Cfg       (Cfg),
      .cand_rec_t(cand_rec_t),
      .job_done_t(job_done_t)
  ) u_tracker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_valid),
      .alloc_i         (alloc),
      .resolve_valid_i (resolve_valid),
      .resolve_i       (resolve),
      .dispatch_valid_i(dispatch_valid),
      .dispatch_entry_i(dispatch_entry),
      .abort_start_i   (abort_start),
      .clamp_i         (clamp),
      .cpl_base_i      (cpl_base),
      .cpl_log2_i      (cpl_log2),
      .cpl_prod_i      (cpl_prod),
      .cpl_cons_i      (cpl_cons),
      .cpl_prod_inc_o  (cpl_prod_inc),
      .fatal_set_o     (fatal_set),
      .in_flight_o     (in_flight),
      .next_seq_o      (next_seq),
      .entry_live_o    (entry_live),
      .job_done_i      (job_done_i),
      .job_done_valid_i(job_done_valid_i),
      .job_done_ready_o(job_done_ready_o),
      .cand_rec_i      (cand_rec_i),
      .cand_rec_valid_i(cand_rec_valid_i),
      .cand_rec_ready_o(cand_rec_ready_o),
      .wr_cmd_o        (dma_req_o.wr_cmd),
      .wr_cmd_valid_o  (dma_req_o.wr_cmd_valid),
      .wr_cmd_ready_i  (dma_rsp_i.wr_cmd_ready),
      .wr_data_o       (dma_req_o.wr_data),
      .wr_data_valid_o (dma_req_o.wr_data_valid),
      .wr_data_ready_i (dma_rsp_i.wr_data_ready),
      .wr_rsp_i        (dma_rsp_i.wr_rsp),
      .wr_rsp_valid_i  (dma_rsp_i.wr_rsp_valid),
      .wr_rsp_ready_o  (dma_req_o.wr_rsp_ready),
      .log_event_o     (record_log),
      .log_valid_o     (record_log_valid),
      .log_ready_i     (record_log_ready),
      .job_record_o    (job_record),
      .cand_record_o   (cand_record)
  );

  // The host never orphans its own reads: an aborted descriptor read is drained by the fetch.
  assign dma_req_o.orphan = 1'b0;

  // ERROR LOG
  gsk_log_event_t host_log;
  logic           host_log_valid;
  logic           host_log_ready;

  gsk_host_logmerge u_logmerge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .record_event_i(record_log),
      .record_valid_i(record_log_valid),
      .record_ready_o(record_log_ready),
      .read_event_i  (read_log),
      .read_valid_i  (read_log_valid),
      .event_o       (host_log),
      .valid_o       (host_log_valid),
      .ready_i       (host_log_ready)
  );

  gsk_log_event_t [NumLogSources-1:0] log_events;
  logic           [NumLogSources-1:0] log_valids;
  logic           [NumLogSources-1:0] log_readies;

  assign log_events     = {log_event_i, host_log};
  assign log_valids     = {log_valid_i, host_log_valid};
  assign host_log_ready = log_readies[SourceHost];
  assign log_ready_o    = log_readies[NumLogSources-1:1];

  gsk_host_errlog #(
      .NumSources(NumLogSources),
      .Depth     (LogDepth),
      .SourceIds (LogSourceIds)
  ) u_errlog (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .event_i         (log_events),
      .event_valid_i   (log_valids),
      .event_ready_o   (log_readies),
      .head_o          (log_head),
      .count_o         (log_count),
      .overflow_o      (log_overflow),
      .pop_i           (log_pop),
      .overflow_clear_i(log_overflow_clear)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  register_hit_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(regs_rd_hit && regions_rd_hit)
      && !(wr_valid && regs_wr_hit && regions_wr_hit));
`endif

endmodule
