// Cover points of the decoder core, bound to every gsk_core instance.
module gsk_core_cover
  import gsk_pkg::*;
#(
    parameter gsk_cfg_t Cfg = GskCfgLarge
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             task_valid_i,
    input logic             task_ready_o,
    input gsk_task_t        task_i,
    input logic             result_valid_o,
    input logic             result_ready_i,
    input gsk_task_result_t result_o,
    input logic             plan_wr_valid_i,
    input gsk_plan_wr_t     plan_wr_i
);

  localparam int unsigned LeafW = NIndexW + 1;
  localparam int unsigned NumTags = 1 << TaskTagW;
  localparam logic [LeafW-1:0] NoLeaf = '1;

  // PLAN SLOTS
  // The planner writes the header last and a core test writes it first, so the first CRC
  // leaf is taken over the node entries below num_nodes when the task is accepted.
  logic [1:0][MaxNodes-1:0][LeafW-1:0] crc_leaf_q;
  logic [1:0][NodeAddrW:0] num_nodes_q;
  logic [1:0] plain_q;

  always_ff @(posedge clk_i) begin
    if (plan_wr_valid_i && plan_wr_i.sel == PlanWrNode) begin
      if (plan_wr_i.node.kind == NodeCrc) begin
        crc_leaf_q[plan_wr_i.slot][plan_wr_i.addr] <= LeafW'(plan_wr_i.node.leaf);
      end else if (plan_wr_i.node.rep_crc) begin
        crc_leaf_q[plan_wr_i.slot][plan_wr_i.addr] <=
            LeafW'(plan_wr_i.node.leaf) + (LeafW'(1) << plan_wr_i.node.size_log2) - 1'b1;
      end else begin
        crc_leaf_q[plan_wr_i.slot][plan_wr_i.addr] <= NoLeaf;
      end
    end
    if (plan_wr_valid_i && plan_wr_i.sel == PlanWrHeader) begin
      num_nodes_q[plan_wr_i.slot] <= plan_wr_i.header.num_nodes;
      plain_q[plan_wr_i.slot] <= KW'(plan_wr_i.header.a) == plan_wr_i.header.k;
    end
  end

  // TASKS BY TAG
  logic task_fire;
  logic result_fire;
  logic [NumTags-1:0][LeafW-1:0] tag_first_crc_q;
  logic [NumTags-1:0][NLog2W-1:0] tag_n_log2_q;

  assign task_fire   = task_valid_i && task_ready_o;
  assign result_fire = result_valid_o && result_ready_i;

  function automatic logic [LeafW-1:0] first_crc_leaf(logic slot);
    logic [LeafW-1:0] leaf = NoLeaf;
    for (int unsigned i = 0; i < MaxNodes; i++) begin
      if (i < num_nodes_q[slot] && crc_leaf_q[slot][i] < leaf) leaf = crc_leaf_q[slot][i];
    end
    return leaf;
  endfunction

  always_ff @(posedge clk_i) begin
    if (task_fire) begin
      tag_first_crc_q[task_i.tag] <= first_crc_leaf(task_i.plan_slot);
      tag_n_log2_q[task_i.tag] <= task_i.n_log2;
    end
  end

  // OUTCOMES
  logic done;
  logic early;
  logic [LeafW-1:0] result_first_crc;

  assign done = result_fire && result_o.status == TaskDone;
  assign early = LeafW'(result_o.et_index) < (LeafW'(1) << tag_n_log2_q[result_o.tag]);
  assign result_first_crc = tag_first_crc_q[result_o.tag];

  // COVER POINTS
  n32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.n_log2 == 5);
  n64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.n_log2 == 6);
  n128 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.n_log2 == 7);
  n256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.n_log2 == 8);
  n512 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.n_log2 == 9);
  if (Cfg.NMaxLog2 >= 10) begin : g_n1024
    n1024 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.n_log2 == 10);
  end

  list1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.list_log2 == 0);
  list2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.list_log2 == 1);
  list4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.list_log2 == 2);
  if (Cfg.NumPaths >= 8) begin : g_list8
    list8 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.list_log2 == 3);
  end

  rntis1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && $countones(
      task_i.rnti_valid
  ) == 1);
  rntis2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && $countones(
      task_i.rnti_valid
  ) == 2);
  rntis3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && $countones(
      task_i.rnti_valid
  ) == 3);
  rntis4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && $countones(
      task_i.rnti_valid
  ) == 4);

  mode_plain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && plain_q[task_i.plan_slot]);

  limit_on :
  cover property (@(posedge clk_i) disable iff (!rst_ni) task_fire && task_i.limit_enable);

  gate_on :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      task_fire && task_i.limit_enable && task_i.gate_factor != '0);

  node_rate0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      plan_wr_valid_i && plan_wr_i.sel == PlanWrNode && plan_wr_i.node.kind == NodeRate0);
  node_rep :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      plan_wr_valid_i && plan_wr_i.sel == PlanWrNode && plan_wr_i.node.kind == NodeRep);
  node_rate1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      plan_wr_valid_i && plan_wr_i.sel == PlanWrNode && plan_wr_i.node.kind == NodeRate1);
  node_spc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      plan_wr_valid_i && plan_wr_i.sel == PlanWrNode && plan_wr_i.node.kind == NodeSpc);
  node_info :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      plan_wr_valid_i && plan_wr_i.sel == PlanWrNode && plan_wr_i.node.kind == NodeInfo);
  node_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      plan_wr_valid_i && plan_wr_i.sel == PlanWrNode && plan_wr_i.node.kind == NodeCrc);

  outcome_detected :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result_o.detected);
  // A decode that reaches the last leaf keeps a survivor and reports it, so undetected
  // at the end has no cover point.
  outcome_early_termination :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && !result_o.detected && early);
  outcome_cancelled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      result_fire && result_o.status == TaskCancelled);

  killed_at_first_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done && !result_o.detected && LeafW'(result_o.et_index) == result_first_crc);

endmodule

bind gsk_core gsk_core_cover #(
    .Cfg(Cfg)
) u_core_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .task_valid_i   (task_valid_i),
    .task_ready_o   (task_ready_o),
    .task_i         (task_i),
    .result_valid_o (result_valid_o),
    .result_ready_i (result_ready_i),
    .result_o       (result_o),
    .plan_wr_valid_i(plan_wr_valid_i),
    .plan_wr_i      (plan_wr_i)
);
