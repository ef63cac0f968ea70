// Blind-search scheduler: expands decode jobs into tasks and runs them on the decoder cores.
module gsk_sched
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter gsk_cfg_t Cfg = GskCfgLarge,
    parameter type job_t = gsk_dec_job_t,
    parameter type cand_rec_t = gsk_cand_rec_t,
    parameter type task_t = gsk_task_t,
    parameter type task_result_t = gsk_task_result_t,
    parameter type rr_req_t = gsk_rr_req_t,
    parameter type rr_rsp_t = gsk_rr_rsp_t,
    parameter type plan_req_t = gsk_plan_req_t,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned CoreW = cfg_core_w(Cfg),
    localparam int unsigned NumSlots = cfg_cce_slots(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Tracker
    input  logic                       job_valid_i      [NumRings],
    output logic                       job_ready_o      [NumRings],
    input  job_t                       job_i            [NumRings],
    output logic                       cand_rec_valid_o,
    input  logic                       cand_rec_ready_i,
    output cand_rec_t                  cand_rec_o,
    output logic                       job_done_valid_o,
    input  logic                       job_done_ready_i,
    output logic                       job_done_ring_o,
    output logic      [      SeqW-1:0] job_done_seq_o,
    output logic      [JobStatusW-1:0] job_done_status_o,

    // Candidate buffer
    input  gsk_region_cfg_t                                region_cfg_i    [NumRegions],
    input  logic            [NumRegions-1:0]               region_overlap_i,
    input  logic            [NumRegions-1:0][NumRings-1:0] ring_mask_i,
    input  logic            [      OccW-1:0]               occasion_i      [NumRegions],
    input  logic            [  NumSlots-1:0]               slot_valid_i,
    output logic            [NumRegions-1:0]               release_o,

    // Accepted decode jobs still at the host, one per ring
    input logic [NumRings-1:0]              held_valid_i,
    input logic [NumRings-1:0][RegionW-1:0] held_region_i,
    input logic [NumRings-1:0][   OccW-1:0] held_occasion_i,

    // Decoder cores
    output logic         [NumCores-1:0] task_valid_o,
    input  logic         [NumCores-1:0] task_ready_i,
    output task_t                       task_o        [NumCores],
    output logic         [NumCores-1:0] cancel_valid_o,
    output logic         [TaskTagW-1:0] cancel_tag_o  [NumCores],
    input  logic         [NumCores-1:0] result_valid_i,
    output logic         [NumCores-1:0] result_ready_o,
    input  task_result_t                result_i      [NumCores],

    // Planner
    output logic      plan_req_valid_o,
    input  logic      plan_req_ready_i,
    output plan_req_t plan_req_o,
    input  logic      plan_done_i,

    // Rate recovery
    output logic    rr_req_valid_o,
    input  logic    rr_req_ready_i,
    output rr_req_t rr_req_o,
    input  logic    rr_done_valid_i,
    input  rr_rsp_t rr_done_i,

    // Recovery controller and host
    input  logic [   NumRings-1:0] flush_i,
    input  logic [   NumRings-1:0] ring_abort_i,
    input  logic [   NumRings-1:0] abort_start_i,
    input  logic [NumJobSlots-1:0] watchdog_i,
    input  logic                   isolate_i,
    output logic [NumJobSlots-1:0] job_active_o,
    output logic [NumJobSlots-1:0] job_tasks_o,
    output logic [       SeqW-1:0] job_seq_o     [NumJobSlots],
    output logic                   parity_valid_o,
    output logic [      CoreW-1:0] parity_core_o,
    output logic [   JobSlotW-1:0] parity_job_o
);

  localparam int unsigned NumOpen = sched_open(Cfg);

  // CONNECTIONS
  logic             [    NumOpen-1:0] open_valid;
  logic             [      StopW-1:0] open_stop    [    NumOpen];
  logic             [NumJobSlots-1:0] job_busy;
  logic             [NumJobSlots-1:0] job_open;
  logic             [    EntryIdxW:0] room;
  logic                               alloc_valid;
  gsk_open_alloc_t                    alloc;
  logic             [    NumOpen-1:0] close_mask;
  logic             [    NumOpen-1:0] jobs_ref;
  logic             [    NumOpen-1:0] dispatch_ref;
  logic             [NumJobSlots-1:0] job_kill;
  logic             [NumJobSlots-1:0] job_drop;
  gsk_cand_status_e                   job_code     [NumJobSlots];
  gsk_job_param_t                     job_param    [NumJobSlots];
  logic                               issue_valid;
  logic                               issue_ready;
  gsk_sched_task_t                    issue;
  logic             [ NumRegions-1:0] region_clear;
  logic                               res_valid;
  gsk_sched_res_t                     res;

  gsk_sched_jobs #(
      .Cfg  (Cfg),
      .job_t(job_t)
  ) u_jobs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid_i),
      .job_ready_o       (job_ready_o),
      .job_i             (job_i),
      .flush_i           (flush_i),
      .ring_abort_i      (ring_abort_i),
      .abort_start_i     (abort_start_i),
      .watchdog_i        (watchdog_i),
      .isolate_i         (isolate_i),
      .region_cfg_i      (region_cfg_i),
      .region_overlap_i  (region_overlap_i),
      .ring_mask_i       (ring_mask_i),
      .occasion_i        (occasion_i),
      .slot_valid_i      (slot_valid_i),
      .release_o         (release_o),
      .region_clear_o    (region_clear),
      .held_valid_i      (held_valid_i),
      .held_region_i     (held_region_i),
      .held_occasion_i   (held_occasion_i),
      .open_entry_valid_i(open_valid),
      .open_stop_i       (open_stop),
      .job_busy_i        (job_busy),
      .job_open_i        (job_open),
      .room_i            (room),
      .alloc_valid_o     (alloc_valid),
      .alloc_o           (alloc),
      .close_mask_o      (close_mask),
      .open_ref_o        (jobs_ref),
      .job_kill_o        (job_kill),
      .job_drop_o        (job_drop),
      .job_code_o        (job_code),
      .job_seq_o         (job_seq_o),
      .job_param_o       (job_param),
      .job_active_o      (job_active_o),
      .issue_valid_o     (issue_valid),
      .issue_ready_i     (issue_ready),
      .issue_o           (issue),
      .job_done_valid_o  (job_done_valid_o),
      .job_done_ready_i  (job_done_ready_i),
      .job_done_ring_o   (job_done_ring_o),
      .job_done_seq_o    (job_done_seq_o),
      .job_done_status_o (job_done_status_o)
  );

  gsk_sched_cands #(
      .Cfg       (Cfg),
      .cand_rec_t(cand_rec_t)
  ) u_cands (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_valid),
      .alloc_i         (alloc),
      .close_mask_i    (close_mask),
      .valid_o         (open_valid),
      .stop_o          (open_stop),
      .ref_i           (jobs_ref | dispatch_ref),
      .res_valid_i     (res_valid),
      .res_i           (res),
      .job_kill_i      (job_kill),
      .job_drop_i      (job_drop),
      .job_code_i      (job_code),
      .job_seq_i       (job_seq_o),
      .job_busy_o      (job_busy),
      .job_open_o      (job_open),
      .cand_rec_valid_o(cand_rec_valid_o),
      .cand_rec_ready_i(cand_rec_ready_i),
      .cand_rec_o      (cand_rec_o)
  );

  gsk_sched_dispatch #(
      .Cfg          (Cfg),
      .task_t       (task_t),
      .task_result_t(task_result_t),
      .rr_req_t     (rr_req_t),
      .plan_req_t   (plan_req_t)
  ) u_dispatch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .issue_valid_i   (issue_valid),
      .issue_ready_o   (issue_ready),
      .issue_i         (issue),
      .job_param_i     (job_param),
      .region_cfg_i    (region_cfg_i),
      .occasion_i      (occasion_i),
      .region_clear_i  (region_clear),
      .stop_i          (open_stop),
      .job_kill_i      (job_kill),
      .ref_o           (dispatch_ref),
      .job_tasks_o     (job_tasks_o),
      .room_o          (room),
      .res_valid_o     (res_valid),
      .res_o           (res),
      .task_valid_o    (task_valid_o),
      .task_ready_i    (task_ready_i),
      .task_o          (task_o),
      .cancel_valid_o  (cancel_valid_o),
      .cancel_tag_o    (cancel_tag_o),
      .result_valid_i  (result_valid_i),
      .result_ready_o  (result_ready_o),
      .result_i        (result_i),
      .plan_req_valid_o(plan_req_valid_o),
      .plan_req_ready_i(plan_req_ready_i),
      .plan_req_o      (plan_req_o),
      .plan_done_i     (plan_done_i),
      .rr_req_valid_o  (rr_req_valid_o),
      .rr_req_ready_i  (rr_req_ready_i),
      .rr_req_o        (rr_req_o),
      .rr_done_i       (rr_done_valid_i),
      .rr_llr_error_i  (rr_done_i.llr_error),
      .rr_scale_i      (rr_done_i.scale),
      .parity_valid_o  (parity_valid_o),
      .parity_core_o   (parity_core_o),
      .parity_job_o    (parity_job_o)
  );

endmodule
