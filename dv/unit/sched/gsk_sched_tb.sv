// Scheduler with its struct and array ports flattened for the cocotb testbench.
module gsk_sched_tb
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter gsk_cfg_t Cfg = GskCfgBuild,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned NumSlots = cfg_cce_slots(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [NumRings-1:0] job_valid_i,
    output logic         [NumRings-1:0] job_ready_o,
    input  gsk_dec_job_t                job0_i,
    input  gsk_dec_job_t                job1_i,

    output logic                           cand_rec_valid_o,
    input  logic                           cand_rec_ready_i,
    output gsk_cand_rec_t                  cand_rec_o,
    output logic                           job_done_valid_o,
    input  logic                           job_done_ready_i,
    output logic                           job_done_ring_o,
    output logic          [      SeqW-1:0] job_done_seq_o,
    output logic          [JobStatusW-1:0] job_done_status_o,

    input  gsk_region_cfg_t [NumRegions-1:0]               region_cfg_i,
    input  logic            [NumRegions-1:0]               region_overlap_i,
    input  logic            [NumRegions-1:0][NumRings-1:0] ring_mask_i,
    input  logic            [NumRegions-1:0][    OccW-1:0] occasion_i,
    input  logic            [  NumSlots-1:0]               slot_valid_i,
    output logic            [NumRegions-1:0]               release_o,
    input  logic            [  NumRings-1:0]               held_valid_i,
    input  logic            [  NumRings-1:0][ RegionW-1:0] held_region_i,
    input  logic            [  NumRings-1:0][    OccW-1:0] held_occasion_i,

    output logic             [MaxCores-1:0]               task_valid_o,
    // Core 1 inputs are unused in the one-core build.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [MaxCores-1:0]               task_ready_i,
    output gsk_task_t        [MaxCores-1:0]               task_o,
    output logic             [MaxCores-1:0]               cancel_valid_o,
    output logic             [MaxCores-1:0][TaskTagW-1:0] cancel_tag_o,
    input  logic             [MaxCores-1:0]               result_valid_i,
    output logic             [MaxCores-1:0]               result_ready_o,
    input  gsk_task_result_t [MaxCores-1:0]               result_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic          plan_req_valid_o,
    input  logic          plan_req_ready_i,
    output gsk_plan_req_t plan_req_o,
    input  logic          plan_done_i,

    output logic                     rr_req_valid_o,
    input  logic                     rr_req_ready_i,
    output gsk_rr_req_t              rr_req_o,
    input  logic                     rr_done_valid_i,
    input  logic                     rr_llr_error_i,
    input  logic        [ScaleW-1:0] rr_scale_i,

    input  logic [   NumRings-1:0] flush_i,
    input  logic [   NumRings-1:0] ring_abort_i,
    input  logic [NumJobSlots-1:0] watchdog_i,
    input  logic                   isolate_i,
    output logic [NumJobSlots-1:0] job_active_o,
    output logic [NumJobSlots-1:0] job_tasks_o,
    output logic                   parity_valid_o,
    output logic                   parity_core_o,
    output logic [   JobSlotW-1:0] parity_job_o
);

  // The scheduler sees reset until the testbench has pulsed rst_ni once, so assertions stay
  // quiet while the inputs still hold their random start values.
  /* verilator lint_off PROCASSINIT */
  bit                              reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                            sched_rst_n;
  logic                            job_valid         [   NumRings];
  logic                            job_ready         [   NumRings];
  gsk_dec_job_t                    job               [   NumRings];
  gsk_region_cfg_t                 region_cfg        [ NumRegions];
  logic             [    OccW-1:0] occasion          [ NumRegions];
  gsk_task_t                       core_task         [   NumCores];
  logic             [TaskTagW-1:0] core_tag          [   NumCores];
  gsk_task_result_t                core_res          [   NumCores];
  // The recovery controller reads the sequence numbers; this testbench does not.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [    SeqW-1:0] job_seq           [NumJobSlots];
  /* verilator lint_on UNUSEDSIGNAL */
  gsk_rr_rsp_t                     rr_rsp;
  logic             [NumRings-1:0] ring_abort_q;
  logic             [NumRings-1:0] abort_start;

  /* verilator lint_off BLKSEQ */
  always @(negedge rst_ni) reset_seen = 1'b1;
  /* verilator lint_on BLKSEQ */
  assign sched_rst_n = rst_ni && reset_seen;

  assign job_valid[0] = job_valid_i[0];
  assign job_valid[1] = job_valid_i[1];
  assign job[0] = job0_i;
  assign job[1] = job1_i;
  assign job_ready_o = {job_ready[1], job_ready[0]};
  assign rr_rsp.llr_error = rr_llr_error_i;
  assign rr_rsp.scale = rr_scale_i;

  // ABORT START
  // The host raises the start pulse in the first cycle that ABORT reads 1.
  always_ff @(posedge clk_i or negedge sched_rst_n) begin
    if (!sched_rst_n) begin
      ring_abort_q <= '0;
    end else begin
      ring_abort_q <= ring_abort_i;
    end
  end

  assign abort_start = ring_abort_i & ~ring_abort_q;

  for (genvar r = 0; r < NumRegions; r++) begin : gen_region
    assign region_cfg[r] = region_cfg_i[r];
    assign occasion[r]   = occasion_i[r];
  end

  for (genvar c = 0; c < MaxCores; c++) begin : gen_core
    if (c < NumCores) begin : gen_used
      assign task_o[c] = core_task[c];
      assign cancel_tag_o[c] = core_tag[c];
      assign core_res[c] = result_i[c];
    end else begin : gen_absent
      assign task_o[c] = '0;
      assign cancel_tag_o[c] = '0;
    end
  end

  if (NumCores < MaxCores) begin : gen_small
    assign task_valid_o[MaxCores-1:NumCores]   = '0;
    assign cancel_valid_o[MaxCores-1:NumCores] = '0;
    assign result_ready_o[MaxCores-1:NumCores] = '0;
  end

  gsk_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (sched_rst_n),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .cand_rec_valid_o (cand_rec_valid_o),
      .cand_rec_ready_i (cand_rec_ready_i),
      .cand_rec_o       (cand_rec_o),
      .job_done_valid_o (job_done_valid_o),
      .job_done_ready_i (job_done_ready_i),
      .job_done_ring_o  (job_done_ring_o),
      .job_done_seq_o   (job_done_seq_o),
      .job_done_status_o(job_done_status_o),
      .region_cfg_i     (region_cfg),
      .region_overlap_i (region_overlap_i),
      .ring_mask_i      (ring_mask_i),
      .occasion_i       (occasion),
      .slot_valid_i     (slot_valid_i),
      .release_o        (release_o),
      .held_valid_i     (held_valid_i),
      .held_region_i    (held_region_i),
      .held_occasion_i  (held_occasion_i),
      .task_valid_o     (task_valid_o[NumCores-1:0]),
      .task_ready_i     (task_ready_i[NumCores-1:0]),
      .task_o           (core_task),
      .cancel_valid_o   (cancel_valid_o[NumCores-1:0]),
      .cancel_tag_o     (core_tag),
      .result_valid_i   (result_valid_i[NumCores-1:0]),
      .result_ready_o   (result_ready_o[NumCores-1:0]),
      .result_i         (core_res),
      .plan_req_valid_o (plan_req_valid_o),
      .plan_req_ready_i (plan_req_ready_i),
      .plan_req_o       (plan_req_o),
      .plan_done_i      (plan_done_i),
      .rr_req_valid_o   (rr_req_valid_o),
      .rr_req_ready_i   (rr_req_ready_i),
      .rr_req_o         (rr_req_o),
      .rr_done_valid_i  (rr_done_valid_i),
      .rr_done_i        (rr_rsp),
      .flush_i          (flush_i),
      .ring_abort_i     (ring_abort_i),
      .abort_start_i    (abort_start),
      .watchdog_i       (watchdog_i),
      .isolate_i        (isolate_i),
      .job_active_o     (job_active_o),
      .job_tasks_o      (job_tasks_o),
      .job_seq_o        (job_seq),
      .parity_valid_o   (parity_valid_o),
      .parity_core_o    (parity_core_o),
      .parity_job_o     (parity_job_o)
  );

endmodule
