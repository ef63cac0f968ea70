// Recovery controller with its array ports flattened for the cocotb testbench.
module gsk_err_ctrl_tb
  import gsk_pkg::*;
  import gsk_sched_pkg::NumRings;
  import gsk_sched_pkg::NumJobSlots;
  import gsk_sched_pkg::JobSlotW;
#(
    parameter gsk_cfg_t Cfg = GskCfgBuild
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     watchdog_enable_i,
    input  logic                         [           31:0]           watchdog_limit_i,
    input  logic                                                     parity_arm_i,
    input  logic                         [   MaxCores-1:0]           parity_mask_i,
    output logic                                                     parity_inject_done_o,
    input  logic                         [   NumRings-1:0]           abort_i,
    input  logic                                                     isolate_i,
    output logic                         [   MaxCores-1:0]           parity_inject_o,
    input  logic                         [NumJobSlots-1:0]           job_active_i,
    input  logic                         [NumJobSlots-1:0]           job_tasks_i,
    input  logic                         [NumJobSlots-1:0][SeqW-1:0] job_seq_i,
    output logic                         [NumJobSlots-1:0]           watchdog_o,
    output logic                         [   NumRings-1:0]           flush_o,
    input  logic                                                     parity_valid_i,
    input  logic                                                     parity_core_i,
    input  logic                         [   JobSlotW-1:0]           parity_job_i,
    output logic                                                     log_valid_o,
    input  logic                                                     log_ready_i,
    output gsk_host_pkg::gsk_log_event_t                             log_o
);

  gsk_host_pkg::gsk_parity_inject_t            parity_inject;
  logic                             [SeqW-1:0] job_seq       [NumJobSlots];

  assign parity_inject.arm = parity_arm_i;
  assign parity_inject.core_mask = parity_mask_i;

  for (genvar j = 0; j < NumJobSlots; j++) begin : gen_seq
    assign job_seq[j] = job_seq_i[j];
  end

  gsk_err_ctrl #(
      .Cfg(Cfg)
  ) u_err_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .watchdog_enable_i   (watchdog_enable_i),
      .watchdog_limit_i    (watchdog_limit_i),
      .parity_inject_i     (parity_inject),
      .parity_inject_done_o(parity_inject_done_o),
      .abort_i             (abort_i),
      .isolate_i           (isolate_i),
      .parity_inject_o     (parity_inject_o),
      .job_active_i        (job_active_i),
      .job_tasks_i         (job_tasks_i),
      .job_seq_i           (job_seq),
      .watchdog_o          (watchdog_o),
      .flush_o             (flush_o),
      .parity_valid_i      (parity_valid_i),
      .parity_core_i       (parity_core_i),
      .parity_job_i        (parity_job_i),
      .log_valid_o         (log_valid_o),
      .log_ready_i         (log_ready_i),
      .log_o               (log_o)
  );

endmodule
