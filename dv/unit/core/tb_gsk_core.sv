// Decoder core with flat struct ports and the build chosen by GSK_BUILD_SMALL.
module tb_gsk_core
  import gsk_pkg::*;
#(
    parameter gsk_cfg_t Cfg = gsk_pkg::GskCfgBuild,
    localparam int unsigned RowW = $clog2(cfg_chan_rows(Cfg)),
    localparam int unsigned RowLlrs = cfg_chan_row_llrs(Cfg)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                task_valid_i,
    output logic                                task_ready_o,
    input  logic [       $bits(gsk_task_t)-1:0] task_i,
    input  logic                                cancel_valid_i,
    input  logic [                TaskTagW-1:0] cancel_tag_i,
    output logic                                result_valid_o,
    input  logic                                result_ready_i,
    output logic [$bits(gsk_task_result_t)-1:0] result_o,
    input  logic                                plan_wr_valid_i,
    input  logic [    $bits(gsk_plan_wr_t)-1:0] plan_wr_i,
    input  logic                                chan_wr_valid_i,
    input  logic                                chan_wr_slot_i,
    input  logic [                    RowW-1:0] chan_wr_row_i,
    input  logic [         RowLlrs*RecLlrW-1:0] chan_wr_data_i,
    input  logic                                parity_inject_i,
    output logic                                busy_o
);

  gsk_task_result_t                            result;
  logic             [RowLlrs-1:0][RecLlrW-1:0] chan_wr_data;
  logic                                        core_rst_n;

  // Hold the core in reset until rst_ni has been driven low once, because the input's value
  // at time zero is random like every other state.
  logic                                        reset_seen = 1'b0;

  always @(negedge rst_ni) reset_seen <= 1'b1;

  assign core_rst_n   = rst_ni && reset_seen;

  assign result_o     = result;
  assign chan_wr_data = chan_wr_data_i;

  gsk_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .task_valid_i   (task_valid_i),
      .task_ready_o   (task_ready_o),
      .task_i         (gsk_task_t'(task_i)),
      .cancel_valid_i (cancel_valid_i),
      .cancel_tag_i   (cancel_tag_i),
      .result_valid_o (result_valid_o),
      .result_ready_i (result_ready_i),
      .result_o       (result),
      .plan_wr_valid_i(plan_wr_valid_i),
      .plan_wr_i      (gsk_plan_wr_t'(plan_wr_i)),
      .chan_wr_valid_i(chan_wr_valid_i),
      .chan_wr_slot_i (chan_wr_slot_i),
      .chan_wr_row_i  (chan_wr_row_i),
      .chan_wr_data_i (chan_wr_data),
      .parity_inject_i(parity_inject_i),
      .busy_o         (busy_o)
  );

endmodule
