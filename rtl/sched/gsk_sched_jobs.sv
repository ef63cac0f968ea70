// Active decode jobs of the scheduler: intake, task expansion, occasion release and job completion.
module gsk_sched_jobs
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter gsk_cfg_t Cfg = GskCfgLarge,
    parameter type job_t = gsk_dec_job_t,
    localparam int unsigned NumSlots = cfg_cce_slots(Cfg),
    localparam int unsigned NumOpen = sched_open(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs from the tracker
    input  logic job_valid_i[NumRings],
    output logic job_ready_o[NumRings],
    input  job_t job_i      [NumRings],

    // Recovery requests
    input logic [   NumRings-1:0] flush_i,
    input logic [   NumRings-1:0] ring_abort_i,
    input logic [   NumRings-1:0] abort_start_i,
    input logic [NumJobSlots-1:0] watchdog_i,
    input logic                   isolate_i,

    // Regions and buffer state
    input  gsk_region_cfg_t                                region_cfg_i    [NumRegions],
    input  logic            [NumRegions-1:0]               region_overlap_i,
    input  logic            [NumRegions-1:0][NumRings-1:0] ring_mask_i,
    input  logic            [      OccW-1:0]               occasion_i      [NumRegions],
    input  logic            [  NumSlots-1:0]               slot_valid_i,
    output logic            [NumRegions-1:0]               release_o,
    output logic            [NumRegions-1:0]               region_clear_o,
    input  logic            [  NumRings-1:0]               held_valid_i,
    input  logic            [  NumRings-1:0][ RegionW-1:0] held_region_i,
    input  logic            [  NumRings-1:0][    OccW-1:0] held_occasion_i,

    // Candidate table
    input  logic             [    NumOpen-1:0] open_entry_valid_i,
    input  logic             [      StopW-1:0] open_stop_i       [    NumOpen],
    input  logic             [NumJobSlots-1:0] job_busy_i,
    input  logic             [NumJobSlots-1:0] job_open_i,
    input  logic             [    EntryIdxW:0] room_i,
    output logic                               alloc_valid_o,
    output gsk_open_alloc_t                    alloc_o,
    output logic             [    NumOpen-1:0] close_mask_o,
    output logic             [    NumOpen-1:0] open_ref_o,
    output logic             [NumJobSlots-1:0] job_kill_o,
    output logic             [NumJobSlots-1:0] job_drop_o,
    output gsk_cand_status_e                   job_code_o        [NumJobSlots],
    output logic             [       SeqW-1:0] job_seq_o         [NumJobSlots],
    output gsk_job_param_t                     job_param_o       [NumJobSlots],
    output logic             [NumJobSlots-1:0] job_active_o,

    // Tasks towards dispatch
    output logic            issue_valid_o,
    input  logic            issue_ready_i,
    output gsk_sched_task_t issue_o,

    // Job completion towards the tracker
    output logic                  job_done_valid_o,
    input  logic                  job_done_ready_i,
    output logic                  job_done_ring_o,
    output logic [      SeqW-1:0] job_done_seq_o,
    output logic [JobStatusW-1:0] job_done_status_o
);

  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned MaxAlCces = 16;
  localparam logic [KW-1:0] CrcBits = KW'(DciCrcLen);
  localparam logic [NLog2W-1:0] NMaxLog2Low = NLog2W'(9);
  localparam logic [NLog2W-1:0] NMaxLog2High = NLog2W'(10);

  // JOB TABLE
  job_t                               job_q              [NumJobSlots];
  logic             [NumJobSlots-1:0] valid_q;
  logic             [NumJobSlots-1:0] kill_q;
  logic             [NumJobSlots-1:0] walk_q;
  logic             [NumJobSlots-1:0] drop_q;
  logic             [NumJobSlots-1:0] closed_q;
  logic             [NumJobSlots-1:0] cand_ok_q;
  logic             [NumJobSlots-1:0] check_done_q;
  logic             [NumJobSlots-1:0] open_valid_q;
  logic             [ JobStatusW-1:0] status_q           [NumJobSlots];
  gsk_cand_status_e                   code_q             [NumJobSlots];
  logic             [ CandCountW-1:0] cand_q             [NumJobSlots];  // cursor candidate
  logic             [      StopW-1:0] size_q             [NumJobSlots];  // cursor payload size
  logic             [      OpenW-1:0] open_q             [NumJobSlots];
  logic             [   NumRings-1:0] older_q;
  logic             [NumJobSlots-1:0] occ_current_q;
  logic             [NumJobSlots-1:0] occ_older_q;
  logic             [NumJobSlots-1:0] occ_current_step_q;
  logic             [NumJobSlots-1:0] occ_older_step_q;
  logic                               alloc_valid_q;
  gsk_open_alloc_t                    alloc_q;
  logic                               free_valid;
  logic             [      OpenW-1:0] free_index;

  // PER-JOB STATE
  logic             [NumJobSlots-1:0] occ_current;
  logic             [NumJobSlots-1:0] occ_older;
  logic             [NumJobSlots-1:0] occ_newer;
  logic                               occ_step_any;
  logic             [NumJobSlots-1:0] cursor_end;
  logic             [NumJobSlots-1:0] advance;
  logic             [NumJobSlots-1:0] resolved;
  logic             [NumJobSlots-1:0] done_ready;
  logic             [NumJobSlots-1:0] eligible;
  logic             [NumJobSlots-1:0] walking;
  logic             [NumJobSlots-1:0] abort_event;
  logic             [NumJobSlots-1:0] watchdog_event;
  logic             [NumJobSlots-1:0] withdraw_event;
  logic             [ NumRegions-1:0] occ_changed;
  gsk_cand_t                          cursor_cand        [NumJobSlots];  // candidate at the cursor
  logic             [      StopW-1:0] cursor_stop        [NumJobSlots];
  logic             [      StopW-1:0] stop_view          [    NumOpen];
  logic             [NumJobSlots-1:0] job_open;
  logic             [         AW-1:0] cursor_a           [NumJobSlots];
  logic             [NumJobSlots-1:0] cursor_nmax_high;

  // The occasion flags are registered against the counters of the last cycle. A counter
  // moves by at most one a cycle, so in the cycle of a step the flags taken for the next
  // occasion stand in. Task and check selection read the registered flags alone and choose
  // no task in a step cycle, which keeps the counter compare off their paths.
  assign occ_step_any = |occ_changed;

  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_job_state
    logic occ_step;
    assign occ_step = occ_changed[job_q[j].region];
    assign occ_current[j] = occ_step ? occ_current_step_q[j] : occ_current_q[j];
    assign occ_older[j] = occ_step ? occ_older_step_q[j] : occ_older_q[j];
    assign occ_newer[j] = !occ_current[j] && !occ_older[j];
    assign cursor_end[j] = (cand_q[j] >= job_q[j].num_cands);
    assign cursor_cand[j] = job_q[j].cands[cand_q[j][CandW-1:0]];
    assign cursor_a[j] = job_q[j].sizes[size_q[j][SizeW-1:0]];
    assign cursor_nmax_high[j] = job_q[j].n_max_log2_ten;
    assign cursor_stop[j] = stop_view[open_q[j]];
    // The open entry belongs to this job, so the job's own kill flag stands for the zero stop
    // of a killed job.
    assign advance[j] = valid_q[j] && open_valid_q[j] &&
        (kill_q[j] || (size_q[j] >= cursor_stop[j]));
    // A closing job resolves only in its own occasion, so one with no candidate closes
    // nothing early. A dropped job never waits, so an abort always drains.
    assign resolved[j] = valid_q[j] && cursor_end[j] && !open_valid_q[j] && !job_busy_i[j] &&
        !(job_q[j].last_of_occasion && occ_newer[j] && !drop_q[j]);
    assign done_ready[j] = resolved[j] && !job_open[j];
    assign eligible[j] = valid_q[j] && !kill_q[j] && !cursor_end[j] && occ_current_q[j] &&
        cand_ok_q[j] && !advance[j] && (open_valid_q[j] || free_valid) &&
        !region_overlap_i[job_q[j].region];
    assign walking[j] = valid_q[j] && kill_q[j] && walk_q[j] && !cursor_end[j] && !open_valid_q[j];
    assign abort_event[j] = valid_q[j] && flush_i[j/JobsPerRing] && !drop_q[j];
    assign watchdog_event[j] = valid_q[j] && watchdog_i[j] && !kill_q[j];
    // A job past its last candidate is withdrawn too while any of its tasks is open, because a
    // task still gathering its LLRs would read the next occasion's words after the release.
    assign withdraw_event[j] = valid_q[j] && !kill_q[j] && (!cursor_end[j] || job_busy_i[j]) &&
        occ_older[j];
  end

  // INTAKE
  logic [NumRings-1:0] intake;
  logic [NumRings-1:0] intake_local;
  logic [NumRings-1:0] intake_stale;

  for (genvar r = 0; r < NumRings; r++) begin : gen_intake
    logic [OccW-1:0] occ_diff;
    assign job_ready_o[r] = !valid_q[JobsPerRing*r] || !valid_q[JobsPerRing*r+1];
    assign intake[r] = job_valid_i[r] && job_ready_o[r];
    assign intake_local[r] = valid_q[JobsPerRing*r];
    assign occ_diff = job_i[r].occasion - occasion_i[job_i[r].region];
    assign intake_stale[r] = occ_diff[OccW-1];
  end

  // OWN ALLOCATION
  // The table shows its entries from flops, so the allocation of the last cycle, still on its
  // way in, is read here from the cursors' own register.
  for (genvar i = 0; i < NumOpen; i++) begin : gen_stop_view
    assign stop_view[i] = (alloc_valid_q && (alloc_q.index == OpenW'(i))) ? alloc_q.stop :
        open_stop_i[i];
  end

  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_job_open
    assign job_open[j] = job_open_i[j] || (alloc_valid_q && (alloc_q.job == JobSlotW'(j)));
  end

  // FREE TABLE ENTRY
  // The allocation of the last cycle is still on its way into the table.
  always_comb begin
    free_valid = 1'b0;
    free_index = '0;
    for (int unsigned i = 0; i < NumOpen; i++) begin
      if (!open_entry_valid_i[i] && !(alloc_valid_q && (alloc_q.index == OpenW'(i))) &&
          !free_valid) begin
        free_valid = 1'b1;
        free_index = OpenW'(i);
      end
    end
  end

  // TASK SELECTION
  // The urgent ring wins, and within a ring the older job.
  logic                   sel_found;
  logic [   JobSlotW-1:0] sel_job;
  logic                   sel_fire;
  logic                   sel_alloc;
  logic                   walk_found;
  logic [   JobSlotW-1:0] walk_job;
  logic                   walk_fire;
  logic                   sel_valid_q;
  logic                   sel_advance;
  logic                   issue_valid_q;

  // A job that waits only for the first check of its candidate blocks the jobs below it.
  logic [NumJobSlots-1:0] sel_block;

  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_sel_block
    assign sel_block[j] = valid_q[j] && !kill_q[j] && !cursor_end[j] && occ_current_q[j] &&
        (!check_done_q[j] || advance[j]);
  end

  always_comb begin
    logic stop;
    sel_found = 1'b0;
    sel_job   = '0;
    stop      = 1'b0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      for (int unsigned order = 0; order < JobsPerRing; order++) begin
        logic [JobSlotW-1:0] slot;
        slot = JobSlotW'(JobsPerRing * r) + JobSlotW'(older_q[r] ^ order[0]);
        if (eligible[slot] && !sel_found && !stop) begin
          sel_found = 1'b1;
          sel_job   = slot;
        end
        if (sel_block[slot]) stop = 1'b1;
      end
    end
  end

  always_comb begin
    walk_found = 1'b0;
    walk_job   = '0;
    for (int unsigned j = 0; j < NumJobSlots; j++) begin
      if (walking[j] && !walk_found) begin
        walk_found = 1'b1;
        walk_job   = JobSlotW'(j);
      end
    end
  end

  // Tasks are selected only against free core entries, so no task waits in the pipeline
  // while a more urgent job arrives.
  logic [EntryIdxW:0] pipeline_tasks;
  assign pipeline_tasks = (EntryIdxW + 1)'(sel_valid_q) + (EntryIdxW + 1)'(issue_valid_q);
  assign sel_fire = sel_found && !occ_step_any && (!sel_valid_q || sel_advance) &&
      (room_i > pipeline_tasks);
  assign sel_alloc = sel_fire && !open_valid_q[sel_job];
  assign walk_fire = walk_found && free_valid && !sel_alloc;

  // CANDIDATE TABLE ALLOCATION
  gsk_open_alloc_t alloc;

  always_comb begin
    alloc = '0;
    alloc.index = free_index;
    if (sel_alloc) begin
      alloc.job  = sel_job;
      alloc.cand = cand_q[sel_job][CandW-1:0];
      alloc.stop = job_q[sel_job].num_sizes;
    end else begin
      alloc.job    = walk_job;
      alloc.cand   = cand_q[walk_job][CandW-1:0];
      alloc.closed = 1'b1;
      alloc.preset = 1'b1;
      alloc.status = code_q[walk_job];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= sel_alloc || walk_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    alloc_q <= alloc;
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_o = alloc_q;

  // The close leaves from a flop, because the stop it compares against comes from the table.
  logic [NumOpen-1:0] close_mask;
  logic [NumOpen-1:0] close_mask_q;

  always_comb begin
    close_mask = '0;
    for (int unsigned j = 0; j < NumJobSlots; j++) begin
      if ((advance[j] || abort_event[j]) && open_valid_q[j]) close_mask[open_q[j]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_mask_q <= '0;
    end else begin
      close_mask_q <= close_mask;
    end
  end

  assign close_mask_o = close_mask_q;

  // CCE VALID CHECK
  // A job whose current candidate was never checked goes first, in ring priority, so an
  // urgent job is never passed over for want of a check. Jobs still waiting for their CCEs
  // are rechecked in turn. A candidate's CCEs only become valid while its occasion is
  // current, so a passed check holds until the cursor or the occasion moves.
  logic [NumJobSlots-1:0] check_want;
  logic [NumJobSlots-1:0] check_fresh;
  logic                   check_found;
  logic [   JobSlotW-1:0] check_pick;
  logic [   JobSlotW-1:0] check_turn_q;
  logic                   check_valid_q;
  logic [   JobSlotW-1:0] check_job_q;
  logic [ CandCountW-1:0] check_cand_q;
  logic [      SlotW-1:0] check_index_q;
  logic [        AlW-1:0] check_al_q;
  logic                   check_pass;
  logic                   check_end;
  logic [  MaxAlCces-1:0] check_window;
  logic [  MaxAlCces-1:0] check_mask;

  // Every job's slot index is formed beside the pick, so the pick only selects it.
  logic [      SlotW-1:0] check_slot    [NumJobSlots];
  logic [        AlW-1:0] check_al      [NumJobSlots];

  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_check_want
    assign check_slot[j] = SlotW'(region_cfg_i[job_q[j].region].base_slot) +
        SlotW'(cursor_cand[j].start_cce);
    assign check_al[j] = cursor_cand[j].al_log2;
    assign check_want[j] = valid_q[j] && !kill_q[j] && !cursor_end[j] && !cand_ok_q[j] &&
        occ_current_q[j] &&
        !(check_valid_q && (check_job_q == JobSlotW'(j)));
    assign check_fresh[j] = check_want[j] && !check_done_q[j];
  end

  always_comb begin
    check_found = 1'b0;
    check_pick  = '0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      for (int unsigned order = 0; order < JobsPerRing; order++) begin
        logic [JobSlotW-1:0] slot;
        slot = JobSlotW'(JobsPerRing * r) + JobSlotW'(older_q[r] ^ order[0]);
        if (check_fresh[slot] && !check_found) begin
          check_found = 1'b1;
          check_pick  = slot;
        end
      end
    end
    for (int unsigned step = 0; step < NumJobSlots; step++) begin
      logic [JobSlotW-1:0] slot;
      slot = check_turn_q + JobSlotW'(step);
      if (check_want[slot] && !check_found) begin
        check_found = 1'b1;
        check_pick  = slot;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_turn_q  <= '0;
      check_valid_q <= 1'b0;
    end else begin
      if (check_found) check_turn_q <= check_pick + 1'b1;
      check_valid_q <= check_found;
    end
  end

  always_ff @(posedge clk_i) begin
    check_job_q   <= check_pick;
    check_cand_q  <= cand_q[check_pick];
    check_index_q <= check_slot[check_pick];
    check_al_q    <= check_al[check_pick];
  end

  assign check_window = MaxAlCces'(slot_valid_i >> check_index_q);
  assign check_mask = MaxAlCces'((MaxAlCces + 1)'(1) << (5'd1 << check_al_q)) - 1'b1;
  assign check_end = check_valid_q && (cand_q[check_job_q] == check_cand_q) &&
      occ_current[check_job_q] && !occ_changed[job_q[check_job_q].region];
  assign check_pass = check_end && ((check_window | ~check_mask) == '1);

  // CURSORS
  logic [NumJobSlots-1:0] closing;
  logic                   done_fire;
  logic [   JobSlotW-1:0] done_job;

  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_cursor
    localparam int unsigned Ring = j / JobsPerRing;
    logic take;
    assign take = intake[Ring] && (intake_local[Ring] == j[0]);

    always_ff @(posedge clk_i) begin
      if (take) job_q[j] <= job_i[Ring];
    end

    // OCCASION FLAGS
    logic [RegionW-1:0] flag_region;
    logic [   OccW-1:0] flag_occasion;
    logic [   OccW-1:0] flag_diff;
    logic [   OccW-1:0] flag_diff_step;

    assign flag_region = take ? job_i[Ring].region : job_q[j].region;
    assign flag_occasion = take ? job_i[Ring].occasion : job_q[j].occasion;
    assign flag_diff = flag_occasion - occasion_i[flag_region];
    assign flag_diff_step = flag_diff - 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occ_current_q[j]      <= 1'b0;
        occ_older_q[j]        <= 1'b0;
        occ_current_step_q[j] <= 1'b0;
        occ_older_step_q[j]   <= 1'b0;
      end else begin
        occ_current_q[j]      <= (flag_diff == '0);
        occ_older_q[j]        <= flag_diff[OccW-1];
        occ_current_step_q[j] <= (flag_diff_step == '0);
        occ_older_step_q[j]   <= flag_diff_step[OccW-1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[j]      <= 1'b0;
        kill_q[j]       <= 1'b0;
        walk_q[j]       <= 1'b0;
        drop_q[j]       <= 1'b0;
        closed_q[j]     <= 1'b0;
        cand_ok_q[j]    <= 1'b0;
        check_done_q[j] <= 1'b0;
        open_valid_q[j] <= 1'b0;
        status_q[j]     <= JobOk;
        code_q[j]       <= CandOk;
        cand_q[j]       <= '0;
        size_q[j]       <= '0;
        open_q[j]       <= '0;
      end else if (take) begin
        valid_q[j]      <= 1'b1;
        kill_q[j]       <= 1'b0;
        walk_q[j]       <= 1'b0;
        drop_q[j]       <= 1'b0;
        closed_q[j]     <= 1'b0;
        cand_ok_q[j]    <= 1'b0;
        check_done_q[j] <= 1'b0;
        open_valid_q[j] <= 1'b0;
        status_q[j]     <= JobOk;
        code_q[j]       <= CandOk;
        cand_q[j]       <= '0;
        size_q[j]       <= '0;
        // A job of a flushing ring or of a past occasion runs no task.
        if (flush_i[Ring]) begin
          kill_q[j]   <= 1'b1;
          drop_q[j]   <= 1'b1;
          status_q[j] <= JobAborted;
          cand_q[j]   <= job_i[Ring].num_cands;
        end else if (intake_stale[Ring]) begin
          kill_q[j]   <= 1'b1;
          drop_q[j]   <= 1'b1;
          status_q[j] <= JobStaleOccasion;
          cand_q[j]   <= job_i[Ring].num_cands;
        end
      end else if (valid_q[j]) begin
        if (abort_event[j]) begin
          kill_q[j]       <= 1'b1;
          drop_q[j]       <= 1'b1;
          status_q[j]     <= JobAborted;
          cand_q[j]       <= job_q[j].num_cands;
          open_valid_q[j] <= 1'b0;
        end else begin
          if (watchdog_event[j]) begin
            kill_q[j]   <= 1'b1;
            walk_q[j]   <= 1'b1;
            code_q[j]   <= CandTimeout;
            status_q[j] <= JobWatchdog;
          end else if (withdraw_event[j]) begin
            kill_q[j] <= 1'b1;
            walk_q[j] <= 1'b1;
            code_q[j] <= CandWithdrawn;
          end

          if (advance[j]) begin
            cand_q[j]       <= cand_q[j] + 1'b1;
            size_q[j]       <= '0;
            open_valid_q[j] <= 1'b0;
          end else if (sel_fire && (sel_job == JobSlotW'(j))) begin
            if (!open_valid_q[j]) begin
              open_valid_q[j] <= 1'b1;
              open_q[j]       <= free_index;
            end
            size_q[j] <= size_q[j] + 1'b1;
          end else if (walk_fire && (walk_job == JobSlotW'(j))) begin
            cand_q[j] <= cand_q[j] + 1'b1;
          end
        end

        if (advance[j] || abort_event[j] || occ_changed[job_q[j].region]) begin
          cand_ok_q[j]    <= 1'b0;
          check_done_q[j] <= 1'b0;
        end else if (check_end && (check_job_q == JobSlotW'(j))) begin
          cand_ok_q[j]    <= check_pass;
          check_done_q[j] <= 1'b1;
        end

        if (closing[j]) closed_q[j] <= 1'b1;
        if (done_fire && (done_job == JobSlotW'(j))) valid_q[j] <= 1'b0;
      end
    end
  end

  // OLDEST JOB OF EACH RING
  for (genvar r = 0; r < NumRings; r++) begin : gen_older
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        older_q[r] <= 1'b0;
      end else if (done_fire && (done_job[JobSlotW-1] == r[0])) begin
        older_q[r] <= !older_q[r];
      end else if (intake[r] && !valid_q[JobsPerRing*r] && !valid_q[JobsPerRing*r+1]) begin
        older_q[r] <= intake_local[r];
      end
    end
  end

  // SELECTED TASK
  logic            [JobSlotW-1:0] sel_job_q;
  logic            [   OpenW-1:0] sel_open_q;
  logic            [   CandW-1:0] sel_cand_q;
  logic            [   SizeW-1:0] sel_size_q;
  gsk_cand_t                      sel_cand_field_q;
  logic            [      AW-1:0] sel_a_q;
  logic                           sel_nmax_high_q;

  gsk_sched_task_t                issue_q;
  logic                           issue_load;

  assign issue_load  = !issue_valid_q || issue_ready_i;
  assign sel_advance = sel_valid_q && issue_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
    end else if (sel_fire) begin
      sel_valid_q <= 1'b1;
    end else if (sel_advance) begin
      sel_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_fire) begin
      sel_job_q        <= sel_job;
      sel_open_q       <= open_valid_q[sel_job] ? open_q[sel_job] : free_index;
      sel_cand_q       <= cand_q[sel_job][CandW-1:0];
      sel_size_q       <= size_q[sel_job][SizeW-1:0];
      sel_cand_field_q <= cursor_cand[sel_job];
      sel_a_q          <= cursor_a[sel_job];
      sel_nmax_high_q  <= cursor_nmax_high[sel_job];
    end
  end

  // CODE PARAMETERS
  logic         [    KW-1:0] task_k;
  logic         [ DecEW-1:0] task_e;
  logic         [NLog2W-1:0] task_n_log2;
  gsk_rm_mode_e              task_mode;

  assign task_k = KW'(sel_a_q) + CrcBits;
  assign task_e = DecEW'(LlrPerCce) << sel_cand_field_q.al_log2;
  assign task_n_log2 = polar_n_log2(
      (KW + 2)'(task_k), EncEW'(task_e), sel_nmax_high_q ? NMaxLog2High : NMaxLog2Low
  );
  assign task_mode = polar_rm_mode((KW + 2)'(task_k), EncEW'(task_e), task_n_log2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else if (issue_load) begin
      issue_valid_q <= sel_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_advance) begin
      issue_q                    <= '0;
      issue_q.job                <= sel_job_q;
      issue_q.open               <= sel_open_q;
      issue_q.cand               <= sel_cand_q;
      issue_q.size               <= sel_size_q;
      issue_q.chan_key.region    <= job_q[sel_job_q].region;
      issue_q.chan_key.occasion  <= job_q[sel_job_q].occasion;
      issue_q.chan_key.start_cce <= sel_cand_field_q.start_cce;
      issue_q.chan_key.al_log2   <= sel_cand_field_q.al_log2;
      issue_q.chan_key.n_log2    <= task_n_log2;
      issue_q.chan_key.mode      <= task_mode;
      issue_q.k                  <= task_k;
      issue_q.a                  <= sel_a_q;
      issue_q.e                  <= task_e;
    end
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_o = issue_q;

  always_comb begin
    open_ref_o = '0;
    if (sel_valid_q) open_ref_o[sel_open_q] = 1'b1;
    if (issue_valid_q) open_ref_o[issue_q.open] = 1'b1;
  end

  // OCCASION RELEASE
  // A flagged job closes its ring's part once, when it resolves in its own occasion.
  logic [NumJobSlots-1:0][RegionW-1:0] job_region;
  logic [NumJobSlots-1:0][   OccW-1:0] job_occasion;

  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_closing
    assign closing[j] = valid_q[j] && job_q[j].last_of_occasion && !closed_q[j] &&
        occ_current[j] && resolved[j];
    assign job_region[j] = job_q[j].region;
    assign job_occasion[j] = job_q[j].occasion;
  end

  gsk_sched_release u_release (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .isolate_i      (isolate_i),
      .ring_mask_i    (ring_mask_i),
      .occasion_i     (occasion_i),
      .occ_changed_o  (occ_changed),
      .release_o      (release_o),
      .region_clear_o (region_clear_o),
      .ring_abort_i   (ring_abort_i),
      .abort_start_i  (abort_start_i),
      .job_valid_i    (valid_q),
      .job_region_i   (job_region),
      .job_occasion_i (job_occasion),
      .job_resolved_i (resolved),
      .job_closing_i  (closing),
      .held_valid_i   (held_valid_i),
      .held_region_i  (held_region_i),
      .held_occasion_i(held_occasion_i)
  );

  // JOB COMPLETION
  // Each ring reports its jobs in acceptance order.
  logic                  done_found;
  logic                  done_valid_q;
  logic                  done_ring_q;
  logic [      SeqW-1:0] done_seq_q;
  logic [JobStatusW-1:0] done_status_q;

  always_comb begin
    done_found = 1'b0;
    done_job   = '0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      logic [JobSlotW-1:0] slot;
      slot = JobSlotW'(JobsPerRing * r) + JobSlotW'(older_q[r]);
      if (done_ready[slot] && !done_found) begin
        done_found = 1'b1;
        done_job   = slot;
      end
    end
  end

  assign done_fire = done_found && (!done_valid_q || job_done_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else if (done_fire) begin
      done_valid_q <= 1'b1;
    end else if (job_done_ready_i) begin
      done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_fire) begin
      done_ring_q   <= done_job[JobSlotW-1];
      done_seq_q    <= job_q[done_job].seq;
      done_status_q <= status_q[done_job];
    end
  end

  assign job_done_valid_o  = done_valid_q;
  assign job_done_ring_o   = done_ring_q;
  assign job_done_seq_o    = done_seq_q;
  assign job_done_status_o = done_status_q;

  // JOB STATE FOR THE OTHER PARTS
  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_job_out
    assign job_kill_o[j]               = valid_q[j] && kill_q[j];
    assign job_drop_o[j]               = valid_q[j] && drop_q[j];
    assign job_code_o[j]               = code_q[j];
    assign job_seq_o[j]                = job_q[j].seq;
    assign job_param_o[j].list_log2    = job_q[j].list_log2;
    assign job_param_o[j].rnti_valid   = job_q[j].rnti_valid;
    assign job_param_o[j].rnti         = job_q[j].rnti;
    assign job_param_o[j].limit_enable = job_q[j].limit_enable;
    assign job_param_o[j].base_factor  = job_q[j].base_factor;
    assign job_param_o[j].slope_factor = job_q[j].slope_factor;
    assign job_param_o[j].gate_factor  = job_q[j].gate_factor;
  end
  assign job_active_o = valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar r = 0; r < NumRings; r++) begin : gen_ring_asserts
    job_ring_matches_port_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_valid_i[r] |-> job_i[r].ring == r[0]);

  end

  issue_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_o && !issue_ready_i |=> issue_valid_o && $stable(
      issue_o
  ));

  done_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done_valid_o && !job_done_ready_i |=> job_done_valid_o && $stable(
      job_done_seq_o
  ));

  alloc_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_alloc || walk_fire |-> free_valid);

  cursor_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_fire |-> size_q[sel_job] < job_q[sel_job].num_sizes);

  // A closing job with no candidate never takes a table entry.
  alloc_cand_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_alloc || walk_fire |-> cand_q[alloc.job] < job_q[alloc.job].num_cands);

  // The tracker never reports more jobs of a ring than the ring can hold here.
  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_job_asserts
    size_count_legal_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[j] |-> job_q[j].num_sizes inside {[1 : MaxSizes]});
  end
`endif

endmodule
