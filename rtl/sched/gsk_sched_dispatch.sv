// Task dispatch: core choice, slot tags, rate-recovery and planner requests, cancels and results.
module gsk_sched_dispatch
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter gsk_cfg_t Cfg = GskCfgLarge,
    parameter type task_t = gsk_task_t,
    parameter type task_result_t = gsk_task_result_t,
    parameter type rr_req_t = gsk_rr_req_t,
    parameter type plan_req_t = gsk_plan_req_t,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned CoreW = cfg_core_w(Cfg),
    localparam int unsigned NumOpen = sched_open(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Tasks from the job cursors
    input  logic            issue_valid_i,
    output logic            issue_ready_o,
    input  gsk_sched_task_t issue_i,

    // Job, region and candidate state
    input gsk_job_param_t                    job_param_i   [NumJobSlots],
    input gsk_region_cfg_t                   region_cfg_i  [ NumRegions],
    input logic            [       OccW-1:0] occasion_i    [ NumRegions],
    input logic            [ NumRegions-1:0] region_clear_i,
    input logic            [      StopW-1:0] stop_i        [    NumOpen],
    input logic            [NumJobSlots-1:0] job_kill_i,

    output logic [    NumOpen-1:0] ref_o,
    output logic [NumJobSlots-1:0] job_tasks_o,
    output logic [    EntryIdxW:0] room_o,

    // Task outcomes towards the candidate table
    output logic           res_valid_o,
    output gsk_sched_res_t res_o,

    // Decoder cores
    output logic         [NumCores-1:0] task_valid_o,
    input  logic         [NumCores-1:0] task_ready_i,
    output task_t                       task_o        [NumCores],
    output logic         [NumCores-1:0] cancel_valid_o,
    output logic         [TaskTagW-1:0] cancel_tag_o  [NumCores],
    input  logic         [NumCores-1:0] result_valid_i,
    output logic         [NumCores-1:0] result_ready_o,
    input  task_result_t                result_i      [NumCores],

    // Shared planner
    output logic      plan_req_valid_o,
    input  logic      plan_req_ready_i,
    output plan_req_t plan_req_o,
    input  logic      plan_done_i,

    // Shared rate recovery
    output logic    rr_req_valid_o,
    input  logic    rr_req_ready_i,
    output rr_req_t rr_req_o,
    input  logic    rr_done_i,
    input  logic    rr_llr_error_i,
    input  logic    [ScaleW-1:0] rr_scale_i,

    // Parity events towards the recovery controller
    output logic                parity_valid_o,
    output logic [   CoreW-1:0] parity_core_o,
    output logic [JobSlotW-1:0] parity_job_o
);

  localparam int unsigned NumEntries = sched_entries(Cfg);
  localparam int unsigned EntW = $clog2(NumEntries);

  typedef enum logic [1:0] {
    EntWait = 2'd0,  // slots loading or core queue full
    EntOut  = 2'd1,  // offered on the task port
    EntRun  = 2'd2   // accepted by the core
  } entry_state_e;

  // TASK ENTRIES
  // Two per core, entry e belongs to core e / 2. The entry index is the low part of the tag.
  logic            [NumEntries-1:0] ent_valid_q;
  entry_state_e                     ent_state_q   [NumEntries];
  logic            [NumEntries-1:0] ent_cancel_q;
  logic            [      GenW-1:0] ent_gen_q     [NumEntries];
  gsk_sched_task_t                  ent_task_q    [NumEntries];
  logic            [NumEntries-1:0] ent_chan_q;
  logic            [NumEntries-1:0] ent_plan_q;
  logic            [NumEntries-1:0] ent_withdrawn;

  for (genvar e = 0; e < NumEntries; e++) begin : gen_withdrawn
    assign ent_withdrawn[e] = job_kill_i[ent_task_q[e].job] ||
        (stop_i[ent_task_q[e].open] <= StopW'(ent_task_q[e].size));
  end

  // SLOT TAGS, FROM THE SLOT TABLE BELOW
  logic            [SlotsPerCore-1:0] chan_valid    [  NumCores];
  logic            [SlotsPerCore-1:0] chan_loading  [  NumCores];
  logic            [SlotsPerCore-1:0] chan_error    [  NumCores];
  logic            [      ScaleW-1:0] chan_scale    [  NumCores] [SlotsPerCore];
  gsk_chan_key_t                      chan_key      [  NumCores] [SlotsPerCore];
  logic            [SlotsPerCore-1:0] plan_valid    [  NumCores];
  logic            [SlotsPerCore-1:0] plan_loading  [  NumCores];
  gsk_plan_key_t                      plan_key      [  NumCores] [SlotsPerCore];

  // RETRIES
  logic            [  NumEntries-1:0] retry_valid_q;
  gsk_sched_task_t                    retry_task_q  [NumEntries];
  logic                               retry_any;
  logic            [        EntW-1:0] retry_index;

  always_comb begin
    retry_any   = 1'b0;
    retry_index = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (retry_valid_q[e] && !retry_any) begin
        retry_any   = 1'b1;
        retry_index = EntW'(e);
      end
    end
  end

  // INPUT BUFFER
  // Tasks from the job cursors wait in two registers, so the issue ready comes from a flop
  // and the core choice stays off the paths into the job cursors and the candidate table.
  // The buffered tasks are counted against the room, and the buffer costs a cycle per task.
  localparam int unsigned BufDepth = 2;

  logic            [BufDepth-1:0] buf_valid_q;
  gsk_sched_task_t                buf_task_q  [BufDepth];
  logic                           buf_push;
  logic                           buf_pop;
  logic            [ EntryIdxW:0] buf_count;

  assign issue_ready_o = !buf_valid_q[BufDepth-1];
  assign buf_push = issue_valid_i && issue_ready_o;
  assign buf_count = (EntryIdxW + 1)'(buf_valid_q[0]) + (EntryIdxW + 1)'(buf_valid_q[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= '0;
    end else begin
      unique case ({
        buf_push, buf_pop
      })
        2'b10:   buf_valid_q <= {buf_valid_q[0], 1'b1};
        2'b01:   buf_valid_q <= {1'b0, buf_valid_q[1]};
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_pop) buf_task_q[0] <= buf_task_q[1];
    if (buf_push) begin
      if (buf_pop || !buf_valid_q[0]) buf_task_q[0] <= issue_i;
      else buf_task_q[1] <= issue_i;
    end
  end

  // INPUT TASK
  // Retries go first. A task whose candidate was withdrawn, or whose occasion has passed,
  // is dropped here.
  logic            in_valid;
  gsk_sched_task_t in_task;
  gsk_plan_key_t   in_plan_key;
  logic            in_cut;  // job killed or size stopped
  logic            in_stale;  // occasion released
  logic            in_withdrawn;
  logic            in_hold;

  assign in_valid = retry_any || buf_valid_q[0];
  assign in_task = retry_any ? retry_task_q[retry_index] : buf_task_q[0];
  assign in_plan_key = '{
          n_log2: in_task.chan_key.n_log2,
          k: in_task.k,
          al_log2: in_task.chan_key.al_log2,
          mode: in_task.chan_key.mode
      };
  assign in_cut = job_kill_i[in_task.job] || (stop_i[in_task.open] <= StopW'(in_task.size));
  assign in_stale = occasion_i[in_task.chan_key.region] != in_task.chan_key.occasion;
  assign in_withdrawn = in_cut || in_stale;

  // A task dropped for its occasion alone gives its candidate WITHDRAWN here. Its job is
  // withdrawn on the edge after the release, so without this outcome a task that reaches the
  // input in between would leave its candidate with a blank OK record. The drop waits while
  // the last one is pending.
  logic             stale_valid_q;
  logic [OpenW-1:0] stale_open_q;
  logic [SizeW-1:0] stale_size_q;
  logic             stale_push;
  logic             stale_take;

  assign in_hold = in_stale && !in_cut && stale_valid_q;

  // CORE CHOICE
  // The core that holds or is loading the channel slot wins while it has room, otherwise
  // the least-loaded core. Ties go to the lower index.
  logic [NumCores-1:0] core_room;
  logic [NumCores-1:0] core_pos;
  logic [NumCores-1:0] chan_hit;
  logic [NumCores-1:0] chan_hit_slot;
  logic [NumCores-1:0] chan_free;
  logic [NumCores-1:0] chan_free_slot;
  logic [NumCores-1:0] plan_hit;
  logic [NumCores-1:0] plan_hit_slot;
  logic [NumCores-1:0] plan_free;
  logic [NumCores-1:0] plan_free_slot;
  logic [NumCores-1:0] core_ok;
  logic [   LoadW-1:0] core_load [NumCores];

  for (genvar c = 0; c < NumCores; c++) begin : gen_core_view
    logic [SlotsPerCore-1:0] chan_ref;
    logic [SlotsPerCore-1:0] plan_ref;
    logic                    allowed;

    always_comb begin
      chan_ref     = '0;
      plan_ref     = '0;
      core_load[c] = '0;
      core_room[c] = 1'b0;
      core_pos[c]  = 1'b0;
      for (int unsigned pos = 0; pos < TasksPerCore; pos++) begin
        logic [EntW-1:0] e;
        e = EntW'(TasksPerCore * c + pos);
        if (ent_valid_q[e]) begin
          chan_ref[ent_chan_q[e]] = 1'b1;
          plan_ref[ent_plan_q[e]] = 1'b1;
          core_load[c] = core_load[c] + (LoadW'(1) << ent_task_q[e].chan_key.n_log2);
        end else if (!core_room[c]) begin
          core_room[c] = 1'b1;
          core_pos[c]  = pos[0];
        end
      end
    end

    always_comb begin
      chan_hit[c]       = 1'b0;
      chan_hit_slot[c]  = 1'b0;
      chan_free[c]      = 1'b0;
      chan_free_slot[c] = 1'b0;
      plan_hit[c]       = 1'b0;
      plan_hit_slot[c]  = 1'b0;
      plan_free[c]      = 1'b0;
      plan_free_slot[c] = 1'b0;
      for (int unsigned s = 0; s < SlotsPerCore; s++) begin
        if (chan_valid[c][s] && (chan_key[c][s] == in_task.chan_key) && !chan_hit[c]) begin
          chan_hit[c]      = 1'b1;
          chan_hit_slot[c] = s[0];
        end
        if (!chan_ref[s] && !chan_loading[c][s] && !chan_free[c]) begin
          chan_free[c]      = 1'b1;
          chan_free_slot[c] = s[0];
        end
        if (plan_valid[c][s] && (plan_key[c][s] == in_plan_key) && !plan_hit[c]) begin
          plan_hit[c]      = 1'b1;
          plan_hit_slot[c] = s[0];
        end
        if (!plan_ref[s] && !plan_loading[c][s] && !plan_free[c]) begin
          plan_free[c]      = 1'b1;
          plan_free_slot[c] = s[0];
        end
      end
    end

    assign allowed = !in_task.forced || (in_task.forced_core == c[0]);
    assign core_ok[c] = allowed && core_room[c] && (chan_hit[c] || chan_free[c]) &&
        (plan_hit[c] || plan_free[c]);
  end

  logic             best_found;
  logic [CoreW-1:0] best_core;
  logic             best_hit;
  logic [LoadW-1:0] best_load;

  always_comb begin
    best_found = 1'b0;
    best_core  = '0;
    best_hit   = 1'b0;
    best_load  = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (core_ok[c] && (!best_found || (chan_hit[c] && !best_hit) ||
                         ((chan_hit[c] == best_hit) && (core_load[c] < best_load)))) begin
        best_found = 1'b1;
        best_core  = CoreW'(c);
        best_hit   = chan_hit[c];
        best_load  = core_load[c];
      end
    end
  end

  logic            need_rr;
  logic            need_plan;
  logic            can_go;
  logic            commit;
  logic            consume;
  logic            new_chan_slot;
  logic            new_plan_slot;
  logic [EntW-1:0] new_entry;
  logic            rr_room;
  logic            plan_room;

  assign need_rr = !chan_hit[best_core];
  assign need_plan = !plan_hit[best_core];
  assign new_chan_slot = chan_hit[best_core] ? chan_hit_slot[best_core] : chan_free_slot[best_core];
  assign new_plan_slot = plan_hit[best_core] ? plan_hit_slot[best_core] : plan_free_slot[best_core];
  assign new_entry = EntW'(TasksPerCore * best_core) + EntW'(core_pos[best_core]);
  assign can_go = best_found && (!need_rr || rr_room) && (!need_plan || plan_room);
  assign consume = in_valid && (in_withdrawn ? !in_hold : can_go);
  assign commit = consume && !in_withdrawn;
  assign buf_pop = !retry_any && buf_valid_q[0] && (in_withdrawn ? !in_hold : can_go);
  assign stale_push = consume && in_stale && !in_cut;

  // SLOT TAGS AND LOADS
  gsk_sched_slots #(
      .Cfg       (Cfg),
      .rr_req_t  (rr_req_t),
      .plan_req_t(plan_req_t)
  ) u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .load_chan_i     (commit && need_rr),
      .load_plan_i     (commit && need_plan),
      .load_core_i     (best_core),
      .load_chan_slot_i(new_chan_slot),
      .load_plan_slot_i(new_plan_slot),
      .load_key_i      (in_task.chan_key),
      .load_k_i        (in_task.k),
      .load_a_i        (in_task.a),
      .load_e_i        (in_task.e),
      .load_plan_key_i (in_plan_key),
      .region_cfg_i    (region_cfg_i),
      .region_clear_i  (region_clear_i),
      .chan_room_o     (rr_room),
      .plan_room_o     (plan_room),
      .chan_valid_o    (chan_valid),
      .chan_loading_o  (chan_loading),
      .chan_error_o    (chan_error),
      .chan_key_o      (chan_key),
      .plan_valid_o    (plan_valid),
      .plan_loading_o  (plan_loading),
      .plan_key_o      (plan_key),
      .plan_req_valid_o(plan_req_valid_o),
      .plan_req_ready_i(plan_req_ready_i),
      .plan_req_o      (plan_req_o),
      .plan_done_i     (plan_done_i),
      .rr_req_valid_o  (rr_req_valid_o),
      .rr_req_ready_i  (rr_req_ready_i),
      .rr_req_o        (rr_req_o),
      .rr_done_i       (rr_done_i),
      .rr_llr_error_i  (rr_llr_error_i),
      .rr_scale_i      (rr_scale_i),
      .chan_scale_o    (chan_scale)
  );

  // RESULT ARBITRATION
  logic         [  NumCores-1:0] result_grant;
  logic                          result_take;
  logic         [     CoreW-1:0] result_core;
  task_result_t                  result_sel;
  logic         [      EntW-1:0] result_entry;
  logic                          result_parity;
  logic                          result_retry;
  logic         [NumEntries-1:0] llr_error_ent;
  logic                          llr_error_any;
  logic         [      EntW-1:0] llr_error_index;
  logic                          llr_error_take;

  gsk_rr_arb #(
      .NumReq(NumCores)
  ) u_result_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (result_valid_i),
      .gnt_o    (result_grant),
      .advance_i(1'b1)
  );

  assign result_ready_o = result_grant;
  assign result_take = |result_grant;

  always_comb begin
    result_core = '0;
    result_sel  = result_i[0];
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (result_grant[c]) begin
        result_core = CoreW'(c);
        result_sel  = result_i[c];
      end
    end
  end

  assign result_entry  = result_sel.tag[EntW-1:0];
  assign result_parity = result_take && (result_sel.status == TaskParity);
  assign result_retry  = result_parity && !ent_task_q[result_entry].retried;

  for (genvar e = 0; e < NumEntries; e++) begin : gen_llr_error
    localparam int unsigned Core = e / TasksPerCore;
    assign llr_error_ent[e] = ent_valid_q[e] && (ent_state_q[e] == EntWait) &&
        !ent_withdrawn[e] && !chan_loading[Core][ent_chan_q[e]] &&
        chan_error[Core][ent_chan_q[e]];
  end

  always_comb begin
    llr_error_any   = 1'b0;
    llr_error_index = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (llr_error_ent[e] && !llr_error_any) begin
        llr_error_any   = 1'b1;
        llr_error_index = EntW'(e);
      end
    end
  end

  assign stale_take = stale_valid_q && !result_take;
  assign llr_error_take = llr_error_any && !result_take && !stale_valid_q;

  // OCCASION DROPS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_valid_q <= 1'b0;
    end else if (stale_push) begin
      stale_valid_q <= 1'b1;
    end else if (stale_take) begin
      stale_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stale_push) begin
      stale_open_q <= in_task.open;
      stale_size_q <= in_task.size;
    end
  end

  // OUTCOMES
  logic                          res_valid_q;
  gsk_sched_res_t                res_q;
  logic                          parity_valid_q;
  logic           [   CoreW-1:0] parity_core_q;
  logic           [JobSlotW-1:0] parity_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q    <= 1'b0;
      parity_valid_q <= 1'b0;
    end else begin
      res_valid_q    <= (result_take && !result_retry) || stale_take || llr_error_take;
      parity_valid_q <= result_parity;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_take) begin
      res_q.open   <= ent_task_q[result_entry].open;
      res_q.size   <= ent_task_q[result_entry].size;
      res_q.kind   <= result_parity ? ResError : ResTask;
      res_q.error  <= CandParityError;
      res_q.result <= result_sel;
    end else if (stale_valid_q) begin
      res_q.open   <= stale_open_q;
      res_q.size   <= stale_size_q;
      res_q.kind   <= ResError;
      res_q.error  <= CandWithdrawn;
      res_q.result <= '0;
    end else begin
      res_q.open   <= ent_task_q[llr_error_index].open;
      res_q.size   <= ent_task_q[llr_error_index].size;
      res_q.kind   <= ResError;
      res_q.error  <= CandLlrError;
      res_q.result <= '0;
    end
    parity_core_q <= result_core;
    parity_job_q  <= ent_task_q[result_entry].job;
  end

  assign res_valid_o = res_valid_q;
  assign res_o = res_q;
  assign parity_valid_o = parity_valid_q;
  assign parity_core_o = parity_core_q;
  assign parity_job_o = parity_job_q;

  // A parity retry runs once more on the other core, or on the same one in a one-core build.
  logic            retry_push;
  logic [EntW-1:0] retry_free;
  logic            retry_free_found;

  assign retry_push = result_retry;

  always_comb begin
    retry_free_found = 1'b0;
    retry_free       = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (!retry_valid_q[e] && !retry_free_found) begin
        retry_free_found = 1'b1;
        retry_free       = EntW'(e);
      end
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : gen_retry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        retry_valid_q[e] <= 1'b0;
      end else if (retry_push && (retry_free == EntW'(e))) begin
        retry_valid_q[e] <= 1'b1;
      end else if (retry_any && consume && (retry_index == EntW'(e))) begin
        retry_valid_q[e] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (retry_push && (retry_free == EntW'(e))) begin
        retry_task_q[e]             <= ent_task_q[result_entry];
        retry_task_q[e].retried     <= 1'b1;
        retry_task_q[e].forced      <= 1'b1;
        retry_task_q[e].forced_core <= (NumCores > 1) ? !result_core[0] : result_core[0];
      end
    end
  end

  // TASK PORTS AND CANCELS
  logic  [NumCores-1:0]               out_valid_q;
  logic  [NumCores-1:0]               out_pos_q;
  task_t                              out_task_q     [NumCores];
  logic  [NumCores-1:0]               send_found;
  logic  [NumCores-1:0]               send_pos;
  logic  [NumCores-1:0]               cancel_found;
  logic  [NumCores-1:0]               cancel_pos;
  logic  [NumCores-1:0]               cancel_valid_q;
  logic  [TaskTagW-1:0]               cancel_tag_q   [NumCores];
  logic  [NumCores-1:0][TaskTagW-1:0] out_tag;

  // Age of the two entries of each core
  logic  [NumCores-1:0]               core_older_q;

  for (genvar c = 0; c < NumCores; c++) begin : gen_port
    logic other_valid;
    assign other_valid = ent_valid_q[TasksPerCore*c+{31'd0, !core_pos[c]}];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        core_older_q[c] <= 1'b0;
      end else if (commit && (best_core == CoreW'(c))) begin
        core_older_q[c] <= other_valid ? !core_pos[c] : core_pos[c];
      end
    end

    always_comb begin
      send_found[c]   = 1'b0;
      send_pos[c]     = 1'b0;
      cancel_found[c] = 1'b0;
      cancel_pos[c]   = 1'b0;
      // The older entry is offered first, so a core sees its tasks in dispatch order.
      for (int unsigned order = 0; order < TasksPerCore; order++) begin
        logic            pos;
        logic [EntW-1:0] e;
        pos = core_older_q[c] ^ order[0];
        e   = EntW'(TasksPerCore * c) + EntW'(pos);
        if (ent_valid_q[e] && (ent_state_q[e] == EntWait) && !ent_withdrawn[e] &&
            !chan_loading[c][ent_chan_q[e]] && !chan_error[c][ent_chan_q[e]] &&
            !plan_loading[c][ent_plan_q[e]] && !send_found[c]) begin
          send_found[c] = 1'b1;
          send_pos[c]   = pos;
        end
        if (ent_valid_q[e] && (ent_state_q[e] == EntRun) && ent_withdrawn[e] &&
            !ent_cancel_q[e] && !cancel_found[c]) begin
          cancel_found[c] = 1'b1;
          cancel_pos[c]   = pos;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[c]    <= 1'b0;
        out_pos_q[c]      <= 1'b0;
        cancel_valid_q[c] <= 1'b0;
      end else begin
        if (!out_valid_q[c] && send_found[c]) begin
          out_valid_q[c] <= 1'b1;
          out_pos_q[c]   <= send_pos[c];
        end else if (task_ready_i[c]) begin
          out_valid_q[c] <= 1'b0;
        end
        cancel_valid_q[c] <= cancel_found[c];
      end
    end

    always_ff @(posedge clk_i) begin
      logic [EntW-1:0] e;
      e = EntW'(TasksPerCore * c) + EntW'(send_pos[c]);
      if (!out_valid_q[c] && send_found[c]) begin
        out_task_q[c]              <= '0;
        out_task_q[c].tag          <= {ent_gen_q[e], EntryIdxW'(e)};
        out_task_q[c].chan_slot    <= ent_chan_q[e];
        out_task_q[c].plan_slot    <= ent_plan_q[e];
        out_task_q[c].n_log2       <= ent_task_q[e].chan_key.n_log2;
        out_task_q[c].k            <= ent_task_q[e].k;
        out_task_q[c].a            <= ent_task_q[e].a;
        out_task_q[c].list_log2    <= job_param_i[ent_task_q[e].job].list_log2;
        out_task_q[c].rnti_valid   <= job_param_i[ent_task_q[e].job].rnti_valid;
        out_task_q[c].rnti         <= job_param_i[ent_task_q[e].job].rnti;
        out_task_q[c].scale        <= chan_scale[c][ent_chan_q[e]];
        out_task_q[c].limit_enable <= job_param_i[ent_task_q[e].job].limit_enable;
        out_task_q[c].base_factor  <= job_param_i[ent_task_q[e].job].base_factor;
        out_task_q[c].slope_factor <= job_param_i[ent_task_q[e].job].slope_factor;
        out_task_q[c].gate_factor  <= job_param_i[ent_task_q[e].job].gate_factor;
      end
      cancel_tag_q[c] <= {
        ent_gen_q[TasksPerCore*c+cancel_pos[c]], EntryIdxW'(TasksPerCore * c + cancel_pos[c])
      };
    end

    assign out_tag[c] = out_task_q[c].tag;
    assign task_valid_o[c] = out_valid_q[c];
    assign task_o[c] = out_task_q[c];
    assign cancel_valid_o[c] = cancel_valid_q[c];
    assign cancel_tag_o[c] = cancel_tag_q[c];
  end

  // ENTRY STATE
  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry
    localparam int unsigned Core = e / TasksPerCore;
    localparam logic Pos = 1'(e % TasksPerCore);
    logic alloc;
    logic result_free;
    logic drop;
    logic sent;
    logic accepted;

    assign alloc = commit && (new_entry == EntW'(e));
    assign result_free = (result_take && (result_entry == EntW'(e))) ||
        (llr_error_take && (llr_error_index == EntW'(e)));
    assign drop = ent_valid_q[e] && (ent_state_q[e] == EntWait) && ent_withdrawn[e];
    assign sent = !out_valid_q[Core] && send_found[Core] && (send_pos[Core] == Pos);
    assign accepted = out_valid_q[Core] && task_ready_i[Core] && (out_pos_q[Core] == Pos);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ent_valid_q[e]  <= 1'b0;
        ent_state_q[e]  <= EntWait;
        ent_cancel_q[e] <= 1'b0;
        ent_gen_q[e]    <= '0;
        ent_chan_q[e]   <= 1'b0;
        ent_plan_q[e]   <= 1'b0;
      end else if (alloc) begin
        ent_valid_q[e]  <= 1'b1;
        ent_state_q[e]  <= EntWait;
        ent_cancel_q[e] <= 1'b0;
        ent_gen_q[e]    <= ent_gen_q[e] + 1'b1;
        ent_chan_q[e]   <= new_chan_slot;
        ent_plan_q[e]   <= new_plan_slot;
      end else if (result_free || drop) begin
        ent_valid_q[e] <= 1'b0;
      end else begin
        if (sent) ent_state_q[e] <= EntOut;
        if (accepted) ent_state_q[e] <= EntRun;
        if (cancel_found[Core] && (cancel_pos[Core] == Pos)) ent_cancel_q[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc) ent_task_q[e] <= in_task;
    end
  end

  // ROOM FOR NEW TASKS
  // Free entries not yet claimed by a waiting retry.
  logic [EntryIdxW:0] free_count;
  logic [EntryIdxW:0] retry_count;

  always_comb begin
    free_count  = '0;
    retry_count = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      free_count  = free_count + (EntryIdxW + 1)'(!ent_valid_q[e]);
      retry_count = retry_count + (EntryIdxW + 1)'(retry_valid_q[e]);
    end
  end

  assign room_o = (free_count > retry_count + buf_count) ? free_count - retry_count - buf_count :
      '0;

  // REFERENCES
  always_comb begin
    ref_o       = '0;
    job_tasks_o = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (ent_valid_q[e]) begin
        ref_o[ent_task_q[e].open]      = 1'b1;
        job_tasks_o[ent_task_q[e].job] = 1'b1;
      end
      if (retry_valid_q[e]) begin
        ref_o[retry_task_q[e].open]      = 1'b1;
        job_tasks_o[retry_task_q[e].job] = 1'b1;
      end
    end
    for (int unsigned b = 0; b < BufDepth; b++) begin
      if (buf_valid_q[b]) begin
        ref_o[buf_task_q[b].open]      = 1'b1;
        job_tasks_o[buf_task_q[b].job] = 1'b1;
      end
    end
    if (stale_valid_q) ref_o[stale_open_q] = 1'b1;
    if (res_valid_q) ref_o[res_q.open] = 1'b1;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < NumCores; c++) begin : gen_core_asserts
    task_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        task_valid_o[c] && !task_ready_i[c] |=> task_valid_o[c] && $stable(
        out_tag[c]
    ));

    // A core result names a live, accepted entry of that core.
    result_names_entry_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_valid_i[c] && result_ready_o[c] |->
        ent_valid_q[result_i[c].tag[EntW-1:0]] &&
        (ent_state_q[result_i[c].tag[EntW-1:0]] == EntRun) &&
        (ent_gen_q[result_i[c].tag[EntW-1:0]] == result_i[c].tag[TaskTagW-1:EntryIdxW]) &&
        (int'(result_i[c].tag[EntW-1:0]) / TasksPerCore == c));

  end

  // A slot that a sent task reads is never reloaded.
  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry_asserts
    sent_slot_stays_loaded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ent_valid_q[e] && (ent_state_q[e] != EntWait) |->
        !chan_loading[e/TasksPerCore][ent_chan_q[e]] &&
        !plan_loading[e/TasksPerCore][ent_plan_q[e]]);
  end





  // A pending occasion drop reaches the candidate table in the first cycle without a result.
  stale_outcome_sent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stale_valid_q && !result_take |=> res_valid_o && (res_o.kind == ResError) &&
      (res_o.error == CandWithdrawn));

  buffer_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_valid_q[1] |-> buf_valid_q[0]);

  retry_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_push |-> retry_free_found);

`endif

endmodule
