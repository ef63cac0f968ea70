// Path controller and one bank table wired as in the core, with flat ports for cocotb.
module tb_gsk_path_mgr #(
    localparam gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgBuild,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned NumStages = Cfg.NMaxLog2,
    localparam int unsigned StageW = $clog2(NumStages),
    localparam int unsigned PenaltyW = gsk_pkg::PenaltyW,
    localparam int unsigned OffsetW = gsk_pkg::OffsetW,
    localparam int unsigned MaxPaths = gsk_pkg::MaxPaths
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // task
    input  logic                                       start_i,
    input  logic [                gsk_pkg::NLog2W-1:0] n_log2_i,
    input  logic [                    gsk_pkg::AW-1:0] a_i,
    input  logic [                 gsk_pkg::ListW-1:0] list_log2_i,
    input  logic [                gsk_pkg::ScaleW-1:0] scale_i,
    input  logic                                       limit_enable_i,
    input  logic [               gsk_pkg::FactorW-1:0] base_factor_i,
    input  logic [               gsk_pkg::FactorW-1:0] slope_factor_i,
    input  logic [               gsk_pkg::FactorW-1:0] gate_factor_i,
    input  logic [               gsk_pkg::NumRnti-1:0] rnti_valid_i,
    input  logic [gsk_pkg::NumRnti*gsk_pkg::RntiW-1:0] rnti_i,
    input  logic [             gsk_pkg::DciCrcLen-1:0] crc_init_i,
    input  logic                                       cancel_i,
    // pass
    input  logic                                       pass_valid_i,
    output logic                                       pass_ready_o,
    input  logic [                                1:0] pass_kind_i,
    input  logic                                       pass_is_crc_i,
    input  logic [                    gsk_pkg::AW-1:0] pass_index_i,
    input  logic [             gsk_pkg::DciCrcLen-1:0] pass_row_i,
    input  logic [               gsk_pkg::NIndexW-1:0] pass_leaf_i,
    input  logic [                       NumPaths-1:0] pass_hd_i,
    input  logic [              NumPaths*PenaltyW-1:0] pass_base_i,
    input  logic [              NumPaths*PenaltyW-1:0] pass_flip_i,
    output logic                                       rsp_valid_o,
    output logic [                 NumPaths*PathW-1:0] rsp_parent_o,
    output logic [                       NumPaths-1:0] rsp_bit_o,
    output logic [                       NumPaths-1:0] rsp_active_o,
    output logic                                       rsp_none_o,
    // result
    input  logic                                       final_i,
    output logic                                       result_valid_o,
    output logic                                       result_detected_o,
    output logic [                  gsk_pkg::MaxA-1:0] result_payload_o,
    output logic [                                1:0] result_rnti_index_o,
    output logic [                        OffsetW-1:0] result_metric_o,
    output logic [               MaxPaths*OffsetW-1:0] result_path_metrics_o,
    output logic [              gsk_pkg::MaxPathW-1:0] result_selected_path_o,
    output logic [               gsk_pkg::NIndexW-1:0] result_et_index_o,
    output logic [                       NumPaths-1:0] active_o,
    // bank table
    input  logic [                         StageW-1:0] lookup_stage_i,
    output logic [                 NumPaths*PathW-1:0] lookup_bank_o,
    input  logic                                       alloc_valid_i,
    input  logic [                         StageW-1:0] alloc_stage_i,
    input  logic [                       NumPaths-1:0] alloc_mask_i,
    output logic [                 NumPaths*PathW-1:0] alloc_bank_o,
    output logic [                                7:0] num_paths_o
);

  // Hold the design in reset until rst_ni has been driven low once, because the input's value
  // at time zero is random like every other state.
  logic reset_seen = 1'b0;
  logic dut_rst_n;

  always @(negedge rst_ni) reset_seen <= 1'b1;

  assign dut_rst_n = rst_ni && reset_seen;

  gsk_pkg::gsk_task_t                                  task_cfg;
  gsk_pkg::gsk_info_t                                  pass_info;
  // Tag, status and cycles are filled by the core, not by the path controller.
  /* verilator lint_off UNUSEDSIGNAL */
  gsk_pkg::gsk_task_result_t                           result;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      [NumPaths-1:0][PathW-1:0] rsp_parent;

  always_comb begin
    task_cfg              = '0;
    task_cfg.n_log2       = n_log2_i;
    task_cfg.a            = a_i;
    task_cfg.list_log2    = list_log2_i;
    task_cfg.scale        = scale_i;
    task_cfg.limit_enable = limit_enable_i;
    task_cfg.base_factor  = base_factor_i;
    task_cfg.slope_factor = slope_factor_i;
    task_cfg.gate_factor  = gate_factor_i;
    task_cfg.rnti_valid   = rnti_valid_i;
    task_cfg.rnti         = rnti_i;
    pass_info.is_crc      = pass_is_crc_i;
    pass_info.index       = pass_index_i;
    pass_info.row         = pass_row_i;
  end

  // Pass fields held from the pass handshake, as the node unit holds them
  logic [         NumPaths-1:0] pass_hd_q;
  logic [NumPaths*PenaltyW-1:0] pass_base_q;
  logic [NumPaths*PenaltyW-1:0] pass_flip_q;

  always_ff @(posedge clk_i) begin
    if (pass_valid_i && pass_ready_o) begin
      pass_hd_q   <= pass_hd_i;
      pass_base_q <= pass_base_i;
      pass_flip_q <= pass_flip_i;
    end
  end

  gsk_path_ctrl #(
      .Cfg(Cfg)
  ) u_path_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (dut_rst_n),
      .start_i         (start_i),
      .start_task_i    (task_cfg),
      .start_crc_init_i(crc_init_i),
      .cancel_i        (cancel_i),
      .pass_valid_i    (pass_valid_i),
      .pass_ready_o    (pass_ready_o),
      .pass_kind_i     (gsk_core_pkg::gsk_pass_kind_e'(pass_kind_i)),
      .pass_info_i     (pass_info),
      .pass_leaf_i     (pass_leaf_i),
      .pass_hd_i       (pass_hd_q),
      .pass_base_i     (pass_base_q),
      .pass_flip_i     (pass_flip_q),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_parent_o    (rsp_parent),
      .rsp_bit_o       (rsp_bit_o),
      .rsp_active_o    (rsp_active_o),
      .rsp_none_o      (rsp_none_o),
      .final_i         (final_i),
      .result_valid_o  (result_valid_o),
      .result_o        (result),
      .active_o        (active_o)
  );

  assign rsp_parent_o           = rsp_parent;
  assign result_detected_o      = result.detected;
  assign result_payload_o       = result.payload;
  assign result_rnti_index_o    = result.rnti_index;
  assign result_metric_o        = result.metric;
  assign result_path_metrics_o  = result.path_metrics;
  assign result_selected_path_o = result.selected_path;
  assign result_et_index_o      = result.et_index;
  assign num_paths_o            = 8'(NumPaths);

  // The clone follows the response in the same cycle, as in the core.
  gsk_bank_table #(
      .Cfg      (Cfg),
      .NumStages(NumStages)
  ) u_bank_table (
      .clk_i         (clk_i),
      .rst_ni        (dut_rst_n),
      .init_i        (start_i),
      .active_i      (active_o),
      .lookup_stage_i(lookup_stage_i),
      .lookup_bank_o (lookup_bank_o),
      .alloc_valid_i (alloc_valid_i),
      .alloc_stage_i (alloc_stage_i),
      .alloc_mask_i  (alloc_mask_i),
      .alloc_bank_o  (alloc_bank_o),
      .clone_valid_i (rsp_valid_o),
      .clone_parent_i(rsp_parent),
      .clone_active_i(rsp_active_o)
  );

endmodule
