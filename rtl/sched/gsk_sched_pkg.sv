// Types shared by the parts of the blind-search scheduler.
package gsk_sched_pkg;

  import gsk_pkg::*;

  // SIZES
  localparam int unsigned NumRings = 2;
  localparam int unsigned JobsPerRing = 2;  // active decode jobs per ring
  localparam int unsigned NumJobSlots = NumRings * JobsPerRing;
  localparam int unsigned JobSlotW = 2;
  localparam int unsigned TasksPerCore = 2;  // one running, one queued
  localparam int unsigned MaxEntries = TasksPerCore * MaxCores;
  localparam int unsigned EntryIdxW = $clog2(MaxEntries);
  localparam int unsigned GenW = TaskTagW - EntryIdxW;
  localparam int unsigned SlotsPerCore = 2;  // channel and plan slots
  localparam int unsigned OpenW = 3;
  localparam int unsigned StopW = SizeW + 1;
  localparam int unsigned LoadW = NMaxLog2Max + 2;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned sched_entries(gsk_cfg_t cfg);
    return TasksPerCore * cfg.NumCores;
  endfunction

  function automatic int unsigned sched_open(gsk_cfg_t cfg);
    return TasksPerCore * cfg.NumCores + NumJobSlots;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Job codes handed to the tracker.
  localparam int unsigned JobStatusW = 8;
  localparam logic [JobStatusW-1:0] JobOk = 8'h00;
  localparam logic [JobStatusW-1:0] JobAborted = 8'h30;
  localparam logic [JobStatusW-1:0] JobWatchdog = 8'h32;
  localparam logic [JobStatusW-1:0] JobStaleOccasion = 8'h33;

  // SLOT KEYS
  typedef struct packed {
    logic [RegionW-1:0] region;
    logic [OccW-1:0]    occasion;
    logic [CceW-1:0]    start_cce;
    logic [AlW-1:0]     al_log2;
    logic [NLog2W-1:0]  n_log2;
    gsk_rm_mode_e       mode;
  } gsk_chan_key_t;

  // E is 108 times the aggregation level, so the level stands in for it.
  typedef struct packed {
    logic [NLog2W-1:0] n_log2;
    logic [KW-1:0]     k;
    logic [AlW-1:0]    al_log2;
    gsk_rm_mode_e      mode;
  } gsk_plan_key_t;

  // ONE TASK ON ITS WAY TO A CORE
  typedef struct packed {
    logic [JobSlotW-1:0] job;
    logic [OpenW-1:0]    open;
    logic [CandW-1:0]    cand;
    logic [SizeW-1:0]    size;
    logic                retried;
    logic                forced;
    logic                forced_core;
    gsk_chan_key_t       chan_key;
    logic [KW-1:0]       k;
    logic [AW-1:0]       a;
    logic [DecEW-1:0]    e;
  } gsk_sched_task_t;

  // Fields of a job that reach the task port.
  typedef struct packed {
    logic [ListW-1:0]              list_log2;
    logic [NumRnti-1:0]            rnti_valid;
    logic [NumRnti-1:0][RntiW-1:0] rnti;
    logic                          limit_enable;
    logic [FactorW-1:0]            base_factor;
    logic [FactorW-1:0]            slope_factor;
    logic [FactorW-1:0]            gate_factor;
  } gsk_job_param_t;

  // CANDIDATE TABLE
  typedef struct packed {
    logic [OpenW-1:0]    index;
    logic [JobSlotW-1:0] job;
    logic [CandW-1:0]    cand;
    logic                closed;
    logic [StopW-1:0]    stop;
    logic                preset;  // record decided at allocation
    gsk_cand_status_e    status;
  } gsk_open_alloc_t;

  typedef enum logic [1:0] {
    ResTask  = 2'd0,  // a core result, done or cancelled
    ResError = 2'd1   // the task ended without a decode
  } gsk_res_kind_e;

  typedef struct packed {
    logic [OpenW-1:0] open;
    logic [SizeW-1:0] size;
    gsk_res_kind_e    kind;
    gsk_cand_status_e error;
    gsk_task_result_t result;
  } gsk_sched_res_t;

endpackage
