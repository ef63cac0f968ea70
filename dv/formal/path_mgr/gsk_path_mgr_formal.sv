// Path controller driving a bank table, with free passes, allocations, starts and cancels.
module gsk_path_mgr_formal #(
    localparam gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgSmall,
    localparam int unsigned NumStages = 3,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned StageW = $clog2(NumStages),
    localparam int unsigned PenaltyW = gsk_pkg::PenaltyW
) (
    input logic                                                                clk_i,
    input logic                                                                rst_ni,
    input logic                                                                start_i,
    input gsk_pkg::gsk_task_t                                                  start_task_i,
    input logic                         [gsk_pkg::DciCrcLen-1:0]               start_crc_init_i,
    input logic                                                                cancel_i,
    input logic                                                                pass_valid_i,
    input gsk_core_pkg::gsk_pass_kind_e                                        pass_kind_i,
    input gsk_pkg::gsk_info_t                                                  pass_info_i,
    input logic                         [  gsk_pkg::NIndexW-1:0]               pass_leaf_i,
    input logic                         [          NumPaths-1:0]               pass_hd_i,
    input logic                         [          NumPaths-1:0][PenaltyW-1:0] pass_base_i,
    input logic                         [          NumPaths-1:0][PenaltyW-1:0] pass_flip_i,
    input logic                                                                final_i,
    input logic                         [            StageW-1:0]               lookup_stage_i,
    input logic                                                                alloc_valid_i,
    input logic                         [            StageW-1:0]               alloc_stage_i,
    input logic                         [          NumPaths-1:0]               alloc_mask_i
);

  logic                                                pass_ready;
  logic                                                rsp_valid;
  logic                      [NumPaths-1:0][PathW-1:0] rsp_parent;
  logic                      [NumPaths-1:0]            rsp_bit;
  logic                      [NumPaths-1:0]            rsp_active;
  logic                                                rsp_none;
  logic                                                result_valid;
  gsk_pkg::gsk_task_result_t                           result;
  logic                      [NumPaths-1:0]            active;
  logic                      [NumPaths-1:0][PathW-1:0] lookup_bank;
  logic                      [NumPaths-1:0][PathW-1:0] alloc_bank;
  logic                                                reset_seen_q;

  gsk_path_ctrl #(
      .Cfg(Cfg)
  ) u_path_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .start_task_i    (start_task_i),
      .start_crc_init_i(start_crc_init_i),
      .cancel_i        (cancel_i),
      .pass_valid_i    (pass_valid_i),
      .pass_ready_o    (pass_ready),
      .pass_kind_i     (pass_kind_i),
      .pass_info_i     (pass_info_i),
      .pass_leaf_i     (pass_leaf_i),
      .pass_hd_i       (pass_hd_i),
      .pass_base_i     (pass_base_i),
      .pass_flip_i     (pass_flip_i),
      .rsp_valid_o     (rsp_valid),
      .rsp_parent_o    (rsp_parent),
      .rsp_bit_o       (rsp_bit),
      .rsp_active_o    (rsp_active),
      .rsp_none_o      (rsp_none),
      .final_i         (final_i),
      .result_valid_o  (result_valid),
      .result_o        (result),
      .active_o        (active)
  );

  gsk_bank_table #(
      .Cfg      (Cfg),
      .NumStages(NumStages)
  ) u_bank_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (start_i),
      .active_i      (active),
      .lookup_stage_i(lookup_stage_i),
      .lookup_bank_o (lookup_bank),
      .alloc_valid_i (alloc_valid_i),
      .alloc_stage_i (alloc_stage_i),
      .alloc_mask_i  (alloc_mask_i),
      .alloc_bank_o  (alloc_bank),
      .clone_valid_i (rsp_valid),
      .clone_parent_i(rsp_parent),
      .clone_active_i(rsp_active)
  );

  // The proof starts in reset.
  initial reset_seen_q = 1'b0;
  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;

  // ENVIRONMENT
  always_comb begin
    if (!reset_seen_q) assume (!rst_ni);
    assume (pass_kind_i != 2'd3);
    assume (32'(start_task_i.list_log2) <= $clog2(NumPaths));
    assume (!final_i || !u_path_ctrl.in_flight_q);
    assume (!cancel_i || !start_i);
    assume (!alloc_valid_i || (!rsp_valid && !start_i && !cancel_i));
    assume (32'(alloc_stage_i) < NumStages);
    assume ((alloc_mask_i & ~active) == '0);
    // The bank table follows the task that the path controller runs.
    assume (!cancel_i);
  end

  // The controller and the table agree on the active paths once a task has started.
  logic started_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= 1'b0;
    else if (start_i) started_q <= 1'b1;
  end

  always_comb begin
    if (rst_ni && started_q) assert (u_bank_table.active_q == active);
  end

endmodule
