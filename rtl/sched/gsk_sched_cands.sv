// Open candidates of the scheduler: result merging, withdrawal limits and candidate records.
module gsk_sched_cands
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter gsk_cfg_t Cfg = GskCfgLarge,
    parameter type cand_rec_t = gsk_cand_rec_t,
    localparam int unsigned NumOpen = sched_open(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation and closing by the job cursors
    input  logic                          alloc_valid_i,
    input  gsk_open_alloc_t               alloc_i,
    input  logic            [NumOpen-1:0] close_mask_i,
    output logic            [NumOpen-1:0] valid_o,
    output logic            [  StopW-1:0] stop_o       [NumOpen],

    // Tasks still referring to a candidate
    input logic [NumOpen-1:0] ref_i,

    // Task outcomes
    input logic           res_valid_i,
    input gsk_sched_res_t res_i,

    // Job state
    input  logic             [NumJobSlots-1:0] job_kill_i,
    input  logic             [NumJobSlots-1:0] job_drop_i,
    input  gsk_cand_status_e                   job_code_i[NumJobSlots],
    input  logic             [       SeqW-1:0] job_seq_i [NumJobSlots],
    output logic             [NumJobSlots-1:0] job_busy_o,
    output logic             [NumJobSlots-1:0] job_open_o,

    // Candidate records towards the tracker
    output logic      cand_rec_valid_o,
    input  logic      cand_rec_ready_i,
    output cand_rec_t cand_rec_o
);

  // TABLE
  logic             [ NumOpen-1:0] valid_q;
  logic             [ NumOpen-1:0] closed_q;
  logic             [ NumOpen-1:0] has_rec_q;
  logic             [ NumOpen-1:0] killed_q;
  logic             [JobSlotW-1:0] job_q         [NumOpen];
  logic             [   CandW-1:0] cand_q        [NumOpen];
  logic             [   StopW-1:0] stop_q        [NumOpen];
  gsk_cand_result_t                rec_q         [NumOpen];

  // Entries with no task result since allocation
  logic             [ NumOpen-1:0] fresh_q;
  gsk_cand_status_e                alloc_status_q[NumOpen];

  // Path metrics of a record that has no task result.
  localparam logic [MaxPaths-1:0][OffsetW-1:0] NoPathMetrics = '1;

  // ENTRY VIEW
  // The job cursors register an allocation before it reaches the table, so the entry named by
  // alloc_i is read here as if it had been written at the last edge. This keeps the cursors'
  // choice off every path into the table without moving a cycle.
  logic             [ NumOpen-1:0] alloc_hit;
  logic             [ NumOpen-1:0] valid_view;
  logic             [ NumOpen-1:0] closed_view;
  logic             [ NumOpen-1:0] has_rec_view;
  logic             [ NumOpen-1:0] killed_view;
  logic             [ NumOpen-1:0] fresh_view;
  logic             [JobSlotW-1:0] job_view     [NumOpen];
  logic             [   CandW-1:0] cand_view    [NumOpen];
  logic             [   StopW-1:0] stop_view    [NumOpen];
  gsk_cand_status_e                status_view  [NumOpen];

  for (genvar i = 0; i < NumOpen; i++) begin : gen_view
    assign alloc_hit[i] = alloc_valid_i && (alloc_i.index == OpenW'(i));
    assign valid_view[i] = valid_q[i] || alloc_hit[i];
    assign closed_view[i] = alloc_hit[i] ? alloc_i.closed : closed_q[i];
    assign has_rec_view[i] = alloc_hit[i] ? alloc_i.preset : has_rec_q[i];
    assign killed_view[i] = !alloc_hit[i] && killed_q[i];
    assign fresh_view[i] = alloc_hit[i] || fresh_q[i];
    assign job_view[i] = alloc_hit[i] ? alloc_i.job : job_q[i];
    assign cand_view[i] = alloc_hit[i] ? alloc_i.cand : cand_q[i];
    assign stop_view[i] = alloc_hit[i] ? alloc_i.stop : stop_q[i];
    assign status_view[i] = alloc_hit[i] ? alloc_i.status : alloc_status_q[i];
  end

  // The cursors pick a free entry themselves, because they know their own pending allocation.
  assign valid_o = valid_q;

  // COMPLETION
  logic      [ NumOpen-1:0] res_hit;
  logic      [ NumOpen-1:0] complete;
  logic      [ NumOpen-1:0] drop_free;
  logic      [ NumOpen-1:0] valid_next;
  logic                     out_found;
  logic      [   OpenW-1:0] out_index;
  logic                     out_valid_q;
  logic      [JobSlotW-1:0] out_job_q;
  cand_rec_t                out_q;
  logic                     out_load;

  for (genvar i = 0; i < NumOpen; i++) begin : gen_state
    assign res_hit[i] = res_valid_i && (res_i.open == OpenW'(i));
    assign complete[i] = valid_view[i] && closed_view[i] && !ref_i[i] && !res_hit[i];
    assign drop_free[i] = complete[i] && job_drop_i[job_view[i]];
    assign stop_o[i] = stop_q[i];
  end

  always_comb begin
    out_found = 1'b0;
    out_index = '0;
    for (int unsigned i = 0; i < NumOpen; i++) begin
      if (complete[i] && !drop_free[i] && !out_found) begin
        out_found = 1'b1;
        out_index = OpenW'(i);
      end
    end
  end

  assign out_load = out_found && (!out_valid_q || cand_rec_ready_i);

  for (genvar i = 0; i < NumOpen; i++) begin : gen_valid_next
    assign valid_next[i] = valid_view[i] && !drop_free[i] &&
        !(out_load && (out_index == OpenW'(i)));
  end

  // RECORD VIEW
  // An allocation leaves the wide record alone and marks the entry fresh, because the
  // allocation comes late in the cycle and would otherwise drive the enable of every record bit.
  gsk_cand_result_t rec_view[NumOpen];

  always_comb begin
    for (int unsigned i = 0; i < NumOpen; i++) begin
      rec_view[i] = rec_q[i];
      if (fresh_view[i]) begin
        rec_view[i]              = '0;
        rec_view[i].status       = status_view[i];
        rec_view[i].path_metrics = NoPathMetrics;
      end
    end
  end

  // RESULT MERGE
  // The lowest detected size wins. An error stands unless a task detected, and a plain
  // miss keeps the highest size that ran.
  for (genvar i = 0; i < NumOpen; i++) begin : gen_entry
    logic             rec_detected;
    logic             rec_error;
    logic [StopW-1:0] res_stop;
    logic             take_detect;
    logic             take_miss;
    logic             take_error;

    assign rec_detected = has_rec_view[i] && rec_view[i].detected;
    assign rec_error = has_rec_view[i] && (rec_view[i].status != CandOk);
    assign res_stop = StopW'(res_i.size) + 1'b1;
    assign take_detect = res_hit[i] && (res_i.kind == ResTask) &&
        (res_i.result.status == TaskDone) && res_i.result.detected &&
        (!rec_detected || (res_i.size < rec_view[i].size_index));
    assign take_miss = res_hit[i] && (res_i.kind == ResTask) &&
        (res_i.result.status == TaskDone) && !res_i.result.detected && !rec_detected &&
        !rec_error && (!has_rec_view[i] || (res_i.size >= rec_view[i].size_index));
    assign take_error = res_hit[i] && (res_i.kind == ResError) && !rec_detected &&
        (!rec_error || (res_i.size < rec_view[i].size_index));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i]        <= 1'b0;
        closed_q[i]       <= 1'b0;
        has_rec_q[i]      <= 1'b0;
        killed_q[i]       <= 1'b0;
        job_q[i]          <= '0;
        cand_q[i]         <= '0;
        stop_q[i]         <= '0;
        fresh_q[i]        <= 1'b0;
        alloc_status_q[i] <= CandOk;
      end else begin
        valid_q[i]        <= valid_next[i];
        closed_q[i]       <= closed_view[i] || close_mask_i[i];
        has_rec_q[i]      <= has_rec_view[i];
        killed_q[i]       <= killed_view[i];
        job_q[i]          <= job_view[i];
        cand_q[i]         <= cand_view[i];
        stop_q[i]         <= stop_view[i];
        fresh_q[i]        <= fresh_view[i];
        alloc_status_q[i] <= status_view[i];
        if (job_kill_i[job_view[i]] && !complete[i]) killed_q[i] <= 1'b1;
        if (take_detect || take_miss || take_error) begin
          has_rec_q[i] <= 1'b1;
          fresh_q[i]   <= 1'b0;
        end
        if ((take_detect || take_error) && (res_stop < stop_view[i])) stop_q[i] <= res_stop;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take_detect || take_miss) begin
        rec_q[i].status        <= CandOk;
        rec_q[i].detected      <= res_i.result.detected;
        rec_q[i].size_index    <= res_i.size;
        rec_q[i].payload       <= take_detect ? res_i.result.payload : '0;
        rec_q[i].rnti_index    <= take_detect ? res_i.result.rnti_index : '0;
        rec_q[i].metric        <= take_detect ? res_i.result.metric : '0;
        rec_q[i].path_metrics  <= res_i.result.path_metrics;
        rec_q[i].selected_path <= take_detect ? res_i.result.selected_path : '0;
        rec_q[i].cycles        <= res_i.result.cycles;
        rec_q[i].et_index      <= res_i.result.et_index;
      end else if (take_error) begin
        rec_q[i]              <= '0;
        rec_q[i].status       <= res_i.error;
        rec_q[i].size_index   <= res_i.size;
        rec_q[i].path_metrics <= NoPathMetrics;
      end
    end
  end

  // RECORD OUTPUT
  // A candidate still open when its job is withdrawn reports only the withdrawal code,
  // since its lower sizes may not all have run.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_job_q   <= '0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
      out_job_q   <= job_view[out_index];
    end else if (cand_rec_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q.ring   <= job_view[out_index][JobSlotW-1];
      out_q.seq    <= job_seq_i[job_view[out_index]];
      out_q.cand   <= cand_view[out_index];
      out_q.result <= rec_view[out_index];
      if (killed_view[out_index]) begin
        out_q.result              <= '0;
        out_q.result.status       <= job_code_i[job_view[out_index]];
        out_q.result.path_metrics <= NoPathMetrics;
      end
    end
  end

  assign cand_rec_valid_o = out_valid_q;
  assign cand_rec_o = out_q;

  // JOB STATE
  // Both job flags leave from flops, so no path runs through the table between the cursors
  // and dispatch. The open flags are formed from the next state and lose no cycle, but they
  // miss an allocation still on its way in, which the cursors add themselves. The busy flags
  // follow one cycle late. That only delays a job's resolution, because a job that allocates
  // holds its own open entry until the flags show it.
  logic                   out_valid_next;
  logic [   JobSlotW-1:0] out_job_next;
  logic [NumJobSlots-1:0] job_busy;
  logic [NumJobSlots-1:0] job_open_next;
  logic [NumJobSlots-1:0] job_busy_q;
  logic [NumJobSlots-1:0] job_open_q;

  assign out_valid_next = out_load || (out_valid_q && !cand_rec_ready_i);
  assign out_job_next   = out_load ? job_view[out_index] : out_job_q;

  always_comb begin
    job_busy = '0;
    job_open_next = '0;
    for (int unsigned i = 0; i < NumOpen; i++) begin
      if (valid_view[i]) begin
        if (!closed_view[i] || ref_i[i] || res_hit[i]) job_busy[job_view[i]] = 1'b1;
      end
      if (valid_next[i]) job_open_next[job_view[i]] = 1'b1;
    end
    if (out_valid_next) job_open_next[out_job_next] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q <= '0;
      job_open_q <= '0;
    end else begin
      job_busy_q <= job_busy;
      job_open_q <= job_open_next;
    end
  end

  assign job_busy_o = job_busy_q;
  assign job_open_o = job_open_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  alloc_into_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> !valid_q[alloc_i.index]);

  result_for_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i |-> valid_q[res_i.open]);

  ref_for_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ref_i & ~valid_view) == '0);

  record_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_rec_valid_o && !cand_rec_ready_i |=> cand_rec_valid_o && $stable(
      cand_rec_o
  ));
`endif

endmodule
