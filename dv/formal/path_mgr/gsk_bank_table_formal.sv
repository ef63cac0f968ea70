// Bank table under an environment that clones from active parents and writes active paths.
module gsk_bank_table_formal #(
    localparam gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgSmall,
    localparam int unsigned NumStages = 3,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned StageW = $clog2(NumStages)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           init_i,
    input logic [  StageW-1:0]            lookup_stage_i,
    input logic                           alloc_valid_i,
    input logic [  StageW-1:0]            alloc_stage_i,
    input logic [NumPaths-1:0]            alloc_mask_i,
    input logic                           clone_valid_i,
    input logic [NumPaths-1:0][PathW-1:0] clone_parent_i,
    input logic [NumPaths-1:0]            clone_active_i
);

  logic [NumPaths-1:0]            active_q;
  logic [NumPaths-1:0][PathW-1:0] lookup_bank;
  logic [NumPaths-1:0][PathW-1:0] alloc_bank;
  logic                           reset_seen_q;

  gsk_bank_table #(
      .Cfg      (Cfg),
      .NumStages(NumStages)
  ) u_bank_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (init_i),
      .active_i      (active_q),
      .lookup_stage_i(lookup_stage_i),
      .lookup_bank_o (lookup_bank),
      .alloc_valid_i (alloc_valid_i),
      .alloc_stage_i (alloc_stage_i),
      .alloc_mask_i  (alloc_mask_i),
      .alloc_bank_o  (alloc_bank),
      .clone_valid_i (clone_valid_i),
      .clone_parent_i(clone_parent_i),
      .clone_active_i(clone_active_i)
  );

  // ACTIVE PATHS AS THE PATH CONTROLLER SEES THEM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= '0;
    else if (init_i) active_q <= NumPaths'(1);
    else if (clone_valid_i) active_q <= clone_active_i;
  end

  // The proof starts in reset.
  initial reset_seen_q = 1'b0;
  always_ff @(posedge clk_i) reset_seen_q <= 1'b1;


  // ENVIRONMENT
  logic parents_active;
  always_comb begin
    parents_active = 1'b1;
    for (int unsigned l = 0; l < NumPaths; l++) begin
      if (clone_active_i[l] && !active_q[clone_parent_i[l]]) parents_active = 1'b0;
    end
    if (!reset_seen_q) assume (!rst_ni);
    assume (!(alloc_valid_i && clone_valid_i));
    assume (32'(alloc_stage_i) < NumStages);
    assume ((alloc_mask_i & ~active_q) == '0);
    assume (!clone_valid_i || init_i || parents_active);
  end

  // The table's own copy of the active paths follows the same updates.
  always_comb begin
    if (rst_ni) assert (u_bank_table.active_q == active_q);
  end

endmodule
