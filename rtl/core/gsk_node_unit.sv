// Node decisions of every path: sums, repetition tree and the in-node SC of small nodes.
module gsk_node_unit #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned NumPe = Cfg.NumPe,
    localparam int unsigned PeLog2 = $clog2(Cfg.NumPe),
    localparam int unsigned NLog2W = gsk_pkg::NLog2W,
    localparam int unsigned PenaltyW = gsk_pkg::PenaltyW,
    localparam int unsigned LlrW = gsk_pkg::IntLlrW,
    localparam int unsigned SmallSize = 4  // largest node decided leaf by leaf
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,
    input gsk_pkg::gsk_node_kind_e kind_i,
    input logic [NLog2W-1:0] size_log2_i,
    input logic [1:0] leaf_i,  // leaf inside the node
    // step results
    input logic res_valid_i,
    input gsk_core_pkg::llr_t [NumPaths-1:0][NumPe-1:0] res_i,
    input logic res_node_alpha_i,
    input logic res_node_more_i,
    input logic res_node_last_i,
    input logic res_first_i,
    // pass fields, registered when the path controller takes the pass
    output logic ready_o,
    input logic pass_load_i,
    output logic [NumPaths-1:0] hd_o,
    output logic [NumPaths-1:0][PenaltyW-1:0] base_o,
    output logic [NumPaths-1:0][PenaltyW-1:0] flip_o,
    // path manager response
    input logic rsp_valid_i,
    input logic [NumPaths-1:0][PathW-1:0] rsp_parent_i,
    input logic [NumPaths-1:0] rsp_bit_i,
    // node codeword of every new path, valid with the response
    output logic [NumPaths-1:0][SmallSize-1:0] codeword_o,
    output logic [NumPaths-1:0] fill_o
);

  import gsk_pkg::*;
  import gsk_core_pkg::*;

  typedef llr_t [SmallSize-1:0] small_t;

  // LANE MASK
  // Lanes above the node size (or above P for larger nodes) carry stale values. The mask is
  // registered to keep the size decode off the tree paths. The node size is set at least two
  // cycles before the node's first result, so the registered mask is always current.
  logic [NLog2W-1:0] lane_log2;
  logic [ NumPe-1:0] lane_valid;
  logic [ NumPe-1:0] lane_valid_q;

  assign lane_log2 = (size_log2_i < NLog2W'(PeLog2)) ? size_log2_i : NLog2W'(PeLog2);

  always_comb begin
    for (int unsigned i = 0; i < NumPe; i++) lane_valid[i] = i < (1 << lane_log2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= lane_valid;
    end
  end

  // NODE INPUT CAPTURE
  logic capture;
  logic sum_node;

  assign capture  = res_valid_i && res_node_last_i;
  assign sum_node = kind_i inside {NodeRate0, NodeRep};

  // FIRST TREE STAGE
  // Sums and the repetition tree are split over two cycles to meet the clock: the first
  // stage folds groups of lanes, the second finishes them.
  localparam int unsigned FirstLevels = (PeLog2 + 1) / 2;
  localparam int unsigned Groups = NumPe >> FirstLevels;
  localparam int unsigned GroupLanes = NumPe / Groups;
  localparam int unsigned GroupSumW = LlrW + FirstLevels;

  typedef logic signed [GroupSumW-1:0] group_sum_t;

  // Negative lanes are summed as they are and negated once in the second stage, and both
  // sums are balanced trees of masked lanes.
  group_sum_t [NumPaths-1:0][Groups-1:0] group_neg;  // sum of negative lanes, not negated
  group_sum_t [NumPaths-1:0][Groups-1:0] group_pos;
  llr_t       [NumPaths-1:0][Groups-1:0] group_tree;

  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        group_sum_t [GroupLanes-1:0] neg;
        group_sum_t [GroupLanes-1:0] pos;
        for (int unsigned j = 0; j < GroupLanes; j++) begin
          int unsigned i;
          i = g * GroupLanes + j;
          neg[j] = (lane_valid_q[i] && res_i[l][i] < 0) ? GroupSumW'(res_i[l][i]) : '0;
          pos[j] = (lane_valid_q[i] && res_i[l][i] > 0) ? GroupSumW'(res_i[l][i]) : '0;
        end
        for (int unsigned m = GroupLanes / 2; m >= 1; m = m / 2) begin
          for (int unsigned j = 0; j < m; j++) begin
            neg[j] = neg[2*j] + neg[2*j+1];
            pos[j] = pos[2*j] + pos[2*j+1];
          end
        end
        group_neg[l][g] = neg[0];
        group_pos[l][g] = pos[0];
      end
    end
  end

  // Zero lanes above the node size leave the saturating tree exact, so its depth is fixed.
  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      llr_t [NumPe-1:0] h;
      for (int unsigned i = 0; i < NumPe; i++) h[i] = lane_valid_q[i] ? res_i[l][i] : '0;
      for (int unsigned m = NumPe / 2; m >= Groups; m = m / 2) begin
        for (int unsigned i = 0; i < m; i++) h[i] = llr_g(h[i+m], h[i], 1'b0);
      end
      group_tree[l] = h[Groups-1:0];
    end
  end

  logic                                  fold_valid_q;
  logic                                  fold_alpha_q;
  logic                                  fold_first_q;
  logic                                  fold_last_q;
  group_sum_t [NumPaths-1:0][Groups-1:0] fold_neg_q;
  group_sum_t [NumPaths-1:0][Groups-1:0] fold_pos_q;
  llr_t       [NumPaths-1:0][Groups-1:0] fold_tree_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid_q <= 1'b0;
    end else if (flush_i) begin
      fold_valid_q <= 1'b0;
    end else begin
      fold_valid_q <= res_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      fold_alpha_q <= res_node_alpha_i;
      fold_first_q <= res_first_i && !res_node_more_i;
      fold_last_q  <= res_node_last_i;
      fold_neg_q   <= group_neg;
      fold_pos_q   <= group_pos;
      fold_tree_q  <= group_tree;
    end
  end

  // SMALL NODES
  // A node within one group skips the first stage and is decided in the capture cycle. Its
  // lanes all lie in the first group, so its sums are that group's.
  localparam int unsigned GroupLog2 = PeLog2 - FirstLevels;

  logic                              small_sum;
  llr_t [NumPaths-1:0]               small_lambda;
  logic [NumPaths-1:0][PenaltyW-1:0] small_neg;
  logic [NumPaths-1:0][PenaltyW-1:0] small_pos;

  assign small_sum = size_log2_i <= NLog2W'(GroupLog2);

  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      llr_t [Groups-1:0] h;
      small_neg[l] = '0 - PenaltyW'(group_neg[l][0]);
      small_pos[l] = PenaltyW'(unsigned'(group_pos[l][0]));
      for (int unsigned i = 0; i < Groups; i++) h[i] = lane_valid_q[i] ? res_i[l][i] : '0;
      for (int unsigned m = Groups / 2; m >= 1; m = m / 2) begin
        for (int unsigned i = 0; i < m; i++) h[i] = llr_g(h[i+m], h[i], 1'b0);
      end
      small_lambda[l] = h[0];
    end
  end

  // SECOND TREE STAGE
  logic [NumPaths-1:0][PenaltyW-1:0] sum_neg_q;
  logic [NumPaths-1:0][PenaltyW-1:0] sum_pos_q;
  llr_t [NumPaths-1:0]               tree_lambda;
  logic                              fold_capture;

  assign fold_capture = fold_valid_q && fold_last_q;

  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      llr_t [Groups-1:0] h;
      h = fold_tree_q[l];
      for (int unsigned m = Groups / 2; m >= 1; m = m / 2) begin
        for (int unsigned i = 0; i < m; i++) h[i] = llr_g(h[i+m], h[i], 1'b0);
      end
      tree_lambda[l] = h[0];
    end
  end

  // The sums are reset although the first write of a node does not depend on them. In the
  // netlist that write still reads the old sum through two gates that cancel, so an unknown
  // sum would stay unknown and reach the fork metrics.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_neg_q <= '0;
      sum_pos_q <= '0;
    end else if (capture && small_sum) begin
      sum_neg_q <= small_neg;
      sum_pos_q <= small_pos;
    end else if (fold_valid_q && fold_alpha_q && !small_sum) begin
      for (int unsigned l = 0; l < NumPaths; l++) begin
        logic [Groups-1:0][PenaltyW-1:0] neg;
        logic [Groups-1:0][PenaltyW-1:0] pos;
        for (int unsigned g = 0; g < Groups; g++) begin
          neg[g] = PenaltyW'(fold_neg_q[l][g]);
          pos[g] = PenaltyW'(unsigned'(fold_pos_q[l][g]));
        end
        for (int unsigned m = Groups / 2; m >= 1; m = m / 2) begin
          for (int unsigned g = 0; g < m; g++) begin
            neg[g] = neg[2*g] + neg[2*g+1];
            pos[g] = pos[2*g] + pos[2*g+1];
          end
        end
        sum_neg_q[l] <= (fold_first_q ? '0 : sum_neg_q[l]) - neg[0];
        sum_pos_q[l] <= (fold_first_q ? '0 : sum_pos_q[l]) + pos[0];
      end
    end
  end

  // PER-PATH NODE STATE
  llr_t [NumPaths-1:0] rep_lambda_q;
  small_t [NumPaths-1:0] alpha_q;
  logic [NumPaths-1:0][SmallSize-1:0] bits_q;
  logic ready_q;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (flush_i) begin
      ready_q <= 1'b0;
    end else if (capture && (!sum_node || small_sum)) begin
      ready_q <= 1'b1;
    end else if (fold_capture && sum_node && !small_sum) begin
      ready_q <= 1'b1;
    end else if (rsp_valid_i) begin
      ready_q <= kind_i inside {NodeRate1, NodeSpc} && 32'(leaf_i) + 1 < (1 << size_log2_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture && small_sum) rep_lambda_q <= small_lambda;
    else if (fold_capture && !small_sum) rep_lambda_q <= tree_lambda;
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      bits_q <= '0;
      for (int unsigned l = 0; l < NumPaths; l++) begin
        for (int unsigned i = 0; i < SmallSize; i++) alpha_q[l][i] <= res_i[l][i%NumPe];
      end
    end else if (rsp_valid_i) begin
      // A new path continues the node with its parent's input and decided bits.
      for (int unsigned l = 0; l < NumPaths; l++) begin
        alpha_q[l] <= alpha_q[rsp_parent_i[l]];
        bits_q[l] <= bits_q[rsp_parent_i[l]];
        bits_q[l][leaf_i] <= rsp_bit_i[l];
      end
    end
  end

  // IN-NODE SC
  llr_t [NumPaths-1:0] leaf_lambda;

  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      small_t a;
      logic [SmallSize-2:0] u;
      llr_t left0, left1, right0, right1;
      a = alpha_q[l];
      u = bits_q[l][SmallSize-2:0];
      left0 = llr_f(a[0], a[2]);
      left1 = llr_f(a[1], a[3]);
      right0 = llr_g(a[0], a[2], u[0] ^ u[1]);
      right1 = llr_g(a[1], a[3], u[1]);
      leaf_lambda[l] = a[0];
      if (size_log2_i == NLog2W'(1)) begin
        leaf_lambda[l] = leaf_i[0] ? llr_g(a[0], a[1], u[0]) : llr_f(a[0], a[1]);
      end else if (size_log2_i == NLog2W'(2)) begin
        case (leaf_i)
          2'd0: leaf_lambda[l] = llr_f(left0, left1);
          2'd1: leaf_lambda[l] = llr_g(left0, left1, u[0]);
          2'd2: leaf_lambda[l] = llr_f(right0, right1);
          default: leaf_lambda[l] = llr_g(right0, right1, u[2]);
        endcase
      end
    end
  end

  // PASS FIELDS
  // A single leaf is decided straight from the result register, a cycle ahead of the rest.
  logic leaf_node;
  assign leaf_node = kind_i inside {NodeInfo, NodeCrc};

  logic [NumPaths-1:0]               pass_hd;
  logic [NumPaths-1:0][PenaltyW-1:0] pass_base;
  logic [NumPaths-1:0][PenaltyW-1:0] pass_flip;

  always_comb begin
    ready_o = ready_q || (capture && leaf_node);
    for (int unsigned l = 0; l < NumPaths; l++) begin
      llr_t lambda;
      lambda       = (capture && leaf_node) ? res_i[l][0] : leaf_lambda[l];
      pass_hd[l]   = 1'b0;
      pass_base[l] = '0;
      pass_flip[l] = '0;
      case (kind_i)
        NodeRate0: pass_base[l] = sum_neg_q[l];
        NodeRep: begin
          pass_hd[l]   = rep_lambda_q[l] < 0;
          pass_base[l] = (rep_lambda_q[l] < 0) ? sum_pos_q[l] : sum_neg_q[l];
          pass_flip[l] = PenaltyW'(llr_abs(rep_lambda_q[l]));
        end
        NodeSpc: begin
          if (leaf_i == 2'd0) begin
            pass_base[l] = (lambda < 0) ? PenaltyW'(llr_abs(lambda)) : '0;
          end else begin
            pass_hd[l]   = lambda < 0;
            pass_flip[l] = PenaltyW'(llr_abs(lambda));
          end
        end
        default: begin
          pass_hd[l]   = lambda < 0;
          pass_flip[l] = PenaltyW'(llr_abs(lambda));
        end
      endcase
    end
  end

  // PASS REGISTER
  // The in-node SC and the leaf select take most of the cycle, so the pass fields leave
  // the unit from flops and the path controller reads them here until the next pass.
  always_ff @(posedge clk_i) begin
    if (pass_load_i) begin
      hd_o   <= pass_hd;
      base_o <= pass_base;
      flip_o <= pass_flip;
    end
  end

  // NODE CODEWORD
  // Rate-0, repetition and single leaves repeat the decided bit, small nodes are encoded here.
  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      logic [SmallSize-1:0] u;
      u = bits_q[rsp_parent_i[l]];
      u[leaf_i] = rsp_bit_i[l];
      fill_o[l] = rsp_bit_i[l];
      if (size_log2_i == NLog2W'(1)) begin
        codeword_o[l] = {2'b00, u[1], u[0] ^ u[1]};
      end else begin
        codeword_o[l] = {u[3], u[2] ^ u[3], u[1] ^ u[3], u[0] ^ u[1] ^ u[2] ^ u[3]};
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  small_node_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture &&
      kind_i inside {NodeRate1, NodeSpc} |-> size_log2_i inside {NLog2W'(1), NLog2W'(2)});

  leaf_in_node_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |->
      32'(leaf_i) < (1 << size_log2_i) || !(kind_i inside {NodeRate1, NodeSpc}));

  lane_mask_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i &&
      (res_node_alpha_i || res_node_last_i) |-> lane_valid_q == lane_valid);

  rsp_after_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) capture |-> !rsp_valid_i);
`endif

endmodule
