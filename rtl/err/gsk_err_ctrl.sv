// Error and recovery controller: job watchdog, parity events and ring flush.
module gsk_err_ctrl
  import gsk_pkg::*;
  import gsk_sched_pkg::NumRings;
  import gsk_sched_pkg::NumJobSlots;
  import gsk_sched_pkg::JobSlotW;
#(
    parameter gsk_cfg_t Cfg = GskCfgLarge,
    parameter type log_event_t = gsk_host_pkg::gsk_log_event_t,
    parameter type parity_inject_t = gsk_host_pkg::gsk_parity_inject_t,
    localparam int unsigned CoreW = cfg_core_w(Cfg)
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Register file
    input  logic                          watchdog_enable_i,
    input  logic           [        31:0] watchdog_limit_i,
    input  parity_inject_t                parity_inject_i,
    output logic                          parity_inject_done_o,
    input  logic           [NumRings-1:0] abort_i,               // RING_CTRL.ABORT of each ring

    // Engine isolation during the soft reset, and parity injection into the cores
    input  logic                isolate_i,
    output logic [MaxCores-1:0] parity_inject_o,

    // Scheduler
    input  logic [NumJobSlots-1:0] job_active_i,
    input  logic [NumJobSlots-1:0] job_tasks_i,
    input  logic [       SeqW-1:0] job_seq_i     [NumJobSlots],
    output logic [NumJobSlots-1:0] watchdog_o,
    output logic [   NumRings-1:0] flush_o,
    input  logic                   parity_valid_i,
    input  logic [      CoreW-1:0] parity_core_i,
    input  logic [   JobSlotW-1:0] parity_job_i,

    // Error log
    output logic       log_valid_o,
    input  logic       log_ready_i,
    output log_event_t log_o
);

  localparam logic [7:0] CodeWatchdog = gsk_host_pkg::ErrWatchdog;
  localparam logic [7:0] CodeParity = gsk_host_pkg::LogParity;

  // RING FLUSH
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_o <= '0;
    end else begin
      flush_o <= abort_i;
    end
  end

  // WATCHDOG
  // Cycles are counted while the job has a task queued or running on a core.
  logic [NumJobSlots-1:0] watchdog_fired_q;
  logic [NumJobSlots-1:0] watchdog_expire;
  logic [NumJobSlots-1:0] watchdog_pending_q;
  logic [           31:0] watchdog_count_q   [NumJobSlots];

  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_watchdog
    logic active;
    assign active = job_active_i[j] && !isolate_i;
    assign watchdog_expire[j] = active && watchdog_enable_i && !watchdog_fired_q[j] &&
        (watchdog_count_q[j] >= watchdog_limit_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        watchdog_count_q[j] <= '0;
        watchdog_fired_q[j] <= 1'b0;
      end else if (!active) begin
        watchdog_count_q[j] <= '0;
        watchdog_fired_q[j] <= 1'b0;
      end else begin
        if (watchdog_enable_i && job_tasks_i[j] && (watchdog_count_q[j] != '1)) begin
          watchdog_count_q[j] <= watchdog_count_q[j] + 1'b1;
        end
        if (watchdog_expire[j]) watchdog_fired_q[j] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_o <= '0;
    end else begin
      watchdog_o <= watchdog_expire;
    end
  end

  // PARITY INJECTION
  // ARM stays set in the register until the done pulse comes back, so a seen flag keeps
  // the cores from taking it twice.
  logic                inject_seen_q;
  logic [MaxCores-1:0] inject_q;
  logic                inject_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_seen_q <= 1'b0;
      inject_q      <= '0;
      inject_done_q <= 1'b0;
    end else begin
      inject_q      <= '0;
      inject_done_q <= 1'b0;
      if (!parity_inject_i.arm) begin
        inject_seen_q <= 1'b0;
      end else if (!inject_seen_q) begin
        inject_seen_q <= 1'b1;
        inject_q      <= parity_inject_i.core_mask;
        inject_done_q <= 1'b1;
      end
    end
  end

  assign parity_inject_o = inject_q;
  assign parity_inject_done_o = inject_done_q;

  // ERROR LOG
  // One pending parity event per core and one pending watchdog event per job slot. A second
  // parity event of a core that arrives before the log takes the first is merged into it.
  logic       [MaxCores-1:0] parity_pending_q;
  logic       [JobSlotW-1:0] parity_job_q     [MaxCores];
  logic                      parity_found;
  logic       [   CoreW-1:0] parity_pick;
  logic                      watchdog_found;
  logic       [JobSlotW-1:0] watchdog_slot;
  logic                      log_valid_q;
  log_event_t                log_q;
  logic                      log_load;

  always_comb begin
    parity_found   = 1'b0;
    parity_pick    = '0;
    watchdog_found = 1'b0;
    watchdog_slot  = '0;
    for (int unsigned c = 0; c < MaxCores; c++) begin
      if (parity_pending_q[c] && !parity_found) begin
        parity_found = 1'b1;
        parity_pick  = CoreW'(c);
      end
    end
    for (int unsigned j = 0; j < NumJobSlots; j++) begin
      if (watchdog_pending_q[j] && !watchdog_found) begin
        watchdog_found = 1'b1;
        watchdog_slot  = JobSlotW'(j);
      end
    end
  end

  assign log_load = (parity_found || watchdog_found) && (!log_valid_q || log_ready_i);

  for (genvar c = 0; c < MaxCores; c++) begin : gen_parity_pending
    logic arrive;
    logic taken;
    assign arrive = parity_valid_i && !isolate_i && (32'(parity_core_i) == c);
    assign taken  = log_load && parity_found && (32'(parity_pick) == c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        parity_pending_q[c] <= 1'b0;
      end else if (arrive) begin
        parity_pending_q[c] <= 1'b1;
      end else if (taken) begin
        parity_pending_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (arrive) parity_job_q[c] <= parity_job_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_pending_q <= '0;
      log_valid_q        <= 1'b0;
    end else begin
      watchdog_pending_q <= (watchdog_pending_q & ~((log_load && !parity_found) ?
          (NumJobSlots'(1) << watchdog_slot) : '0)) | watchdog_expire;
      if (log_load) log_valid_q <= 1'b1;
      else if (log_ready_i) log_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_load) begin
      log_q           <= '0;
      log_q.seq_valid <= 1'b1;
      if (parity_found) begin
        log_q.code <= CodeParity;
        log_q.ring <= parity_job_q[parity_pick][JobSlotW-1];
        log_q.seq  <= job_seq_i[parity_job_q[parity_pick]];
        log_q.info <= 32'(parity_pick);
      end else begin
        log_q.code <= CodeWatchdog;
        log_q.ring <= watchdog_slot[JobSlotW-1];
        log_q.seq  <= job_seq_i[watchdog_slot];
      end
    end
  end

  assign log_valid_o = log_valid_q;
  assign log_o = log_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  log_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      log_valid_o && !log_ready_i |=> log_valid_o && $stable(
      log_o
  ));

  // The check is written across two cycles, so the reset that follows a random start
  // disables it before it completes.
  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_watchdog_asserts
    watchdog_only_for_active_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !job_active_i[j] |=> !watchdog_o[j]);
  end
`endif

endmodule
