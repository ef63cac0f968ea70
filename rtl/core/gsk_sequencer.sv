// Walk of the node list: descend with f and g, decide the node, combine upward.
module gsk_sequencer #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type step_cmd_t = gsk_core_pkg::gsk_step_cmd_t,
    localparam int unsigned PeLog2 = $clog2(Cfg.NumPe),
    localparam int unsigned NumStages = Cfg.NMaxLog2,
    localparam int unsigned StageW = (NumStages > 1) ? $clog2(NumStages) : 1,
    localparam int unsigned NLog2W = gsk_pkg::NLog2W,
    localparam int unsigned NIndexW = gsk_pkg::NIndexW,
    localparam int unsigned NodeAddrW = gsk_pkg::NodeAddrW,
    localparam int unsigned KW = gsk_pkg::KW
) (
    input  logic                                         clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                         start_i,
    input  logic                                         cancel_i,
    input  logic                         [   NLog2W-1:0] n_log2_i,
    // plan slot reads, one-cycle latency
    output logic                                         node_re_o,
    output logic                         [NodeAddrW-1:0] node_raddr_o,
    input  gsk_pkg::gsk_node_t                           node_rdata_i,
    output logic                                         info_re_o,
    output logic                         [       KW-1:0] info_raddr_o,
    // step engine
    output logic                                         cmd_valid_o,
    input  logic                                         cmd_ready_i,
    output step_cmd_t                                    cmd_o,
    input  logic                                         engine_idle_i,
    // node unit
    output gsk_pkg::gsk_node_kind_e                      node_kind_o,
    output logic                         [   NLog2W-1:0] node_size_log2_o,
    output logic                         [          1:0] node_leaf_o,
    input  logic                                         node_ready_i,
    // partial sums
    output logic                                         ps_load_o,
    output logic                                         ps_load_small_o,
    output logic                                         ps_level_o,
    output logic                         [   StageW-1:0] ps_level_stage_o,
    output logic                                         ps_write_o,
    output logic                         [   StageW-1:0] ps_write_stage_o,
    // path manager
    output logic                                         pass_valid_o,
    input  logic                                         pass_ready_i,
    output gsk_core_pkg::gsk_pass_kind_e                 pass_kind_o,
    output logic                         [  NIndexW-1:0] pass_leaf_o,
    input  logic                                         rsp_valid_i,
    input  logic                                         rsp_none_i,
    output logic                                         final_o,
    input  logic                                         result_valid_i,
    output logic                                         busy_o
);

  import gsk_pkg::*;
  import gsk_core_pkg::*;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqFirst,
    SeqDescend,
    SeqPass,
    SeqResponse,
    SeqCombine,
    SeqFinal,
    SeqResult
  } seq_state_e;

  seq_state_e                 state_q;
  gsk_node_t                  node_q;
  gsk_node_t                  next_q;
  logic                       next_load_q;
  logic       [NodeAddrW-1:0] node_index_q;
  logic       [   NLog2W-1:0] stage_q;  // parent stage of the next step
  logic                       first_step_q;
  logic       [          1:0] leaf_q;
  logic       [   StageW-1:0] level_q;
  logic       [   StageW-1:0] top_q;  // stage of the combined left child
  logic                       ps_pending_q;
  logic       [          1:0] copies_q;  // halves of a root node still to copy

  // NODE SHAPE
  logic       [   NLog2W-1:0] size_log2;
  logic       [   NLog2W-1:0] stop_stage;  // parent stage of the last step
  logic                       small_node;
  logic                       last_leaf;
  logic       [  NIndexW-1:0] node_end;

  assign size_log2  = node_q.size_log2;
  assign small_node = node_q.kind inside {NodeRate1, NodeSpc};
  assign last_leaf  = !small_node || 32'(leaf_q) + 1 == (1 << size_log2);
  assign node_end   = NIndexW'(node_q.leaf) + (NIndexW'(1) << size_log2) - 1'b1;

  // A repetition node wider than P folds its chunks with zero-sum g steps first. A node at
  // the root (a repetition code, K=1) copies the channel as its input and then folds it.
  always_comb begin
    stop_stage = size_log2 + 1'b1;
    if (node_q.kind == NodeRep && size_log2 > NLog2W'(PeLog2)) stop_stage = NLog2W'(PeLog2 + 1);
    else if (size_log2 == n_log2_i) stop_stage = n_log2_i;
  end

  // Lowest set bit of the next node's first leaf: the stage of the finished left subtree.
  logic [StageW-1:0] next_top;
  always_comb begin
    next_top = '0;
    for (int i = NIndexW - 2; i >= 0; i--) begin
      if (next_q.leaf[i]) next_top = StageW'(i);
    end
  end

  // STEP COMMANDS
  always_comb begin
    cmd_o       = '0;
    cmd_o.stage = stage_q;
    cmd_o.op    = StepF;
    if (first_step_q && node_q.leaf != '0) cmd_o.op = StepG;
    else if (stage_q <= size_log2) cmd_o.op = StepGZero;
    cmd_o.forward    = !first_step_q && stage_q <= NLog2W'(PeLog2) && stage_q != n_log2_i;
    cmd_o.node_alpha = stage_q == size_log2 + 1'b1;
    cmd_o.node_last  = stage_q == stop_stage;
    if (copies_q != '0) begin
      cmd_o.op         = (copies_q == 2'd2) ? StepCopyLow : StepCopyHigh;
      cmd_o.forward    = 1'b0;
      cmd_o.node_alpha = 1'b1;
      cmd_o.node_more  = copies_q == 2'd1;
      cmd_o.node_last  = 1'b0;
    end
  end

  assign cmd_valid_o = state_q == SeqDescend;

  // PASS
  always_comb begin
    pass_kind_o = PassInfo;
    pass_leaf_o = NIndexW'(node_q.leaf);
    case (node_q.kind)
      NodeRate0: begin
        pass_kind_o = PassFrozen;
        pass_leaf_o = node_end;
      end
      NodeRep: begin
        pass_kind_o = node_q.rep_crc ? PassCrc : PassInfo;
        pass_leaf_o = node_end;
      end
      NodeRate1: pass_leaf_o = NIndexW'(node_q.leaf) + NIndexW'(leaf_q);
      NodeSpc: begin
        pass_kind_o = (leaf_q == '0) ? PassFrozen : PassInfo;
        pass_leaf_o = NIndexW'(node_q.leaf) + NIndexW'(leaf_q);
      end
      NodeCrc:   pass_kind_o = PassCrc;
      default:   pass_kind_o = PassInfo;
    endcase
  end

  assign pass_valid_o     = state_q == SeqPass && node_ready_i;
  assign node_kind_o      = node_q.kind;
  assign node_size_log2_o = size_log2;
  assign node_leaf_o      = leaf_q;

  // The information entry of the coming leaf is read a cycle ahead of its pass.
  logic [ 1:0] info_leaf;
  logic [KW:0] info_index;

  always_comb begin
    info_leaf  = (state_q == SeqResponse) ? leaf_q + 1'b1 : leaf_q;
    info_index = (KW + 1)'(node_q.info);
    if (node_q.kind == NodeRate1) info_index += (KW + 1)'(info_leaf);
    if (node_q.kind == NodeSpc && info_leaf != '0) info_index += (KW + 1)'(info_leaf - 1'b1);
    if (info_index > (KW + 1)'(MaxK - 1)) info_index = (KW + 1)'(MaxK - 1);
  end

  assign info_re_o    = state_q != SeqIdle;
  assign info_raddr_o = KW'(info_index);

  // NODE LIST READS
  logic node_switch;
  logic rsp_done;
  assign rsp_done    = state_q == SeqResponse && rsp_valid_i;
  assign node_switch = rsp_done && !rsp_none_i && last_leaf && !node_q.last;

  always_comb begin
    node_re_o    = 1'b0;
    node_raddr_o = '0;
    if (state_q == SeqIdle && start_i) begin
      node_re_o = 1'b1;
    end else if (state_q == SeqFirst) begin
      node_re_o    = 1'b1;
      node_raddr_o = NodeAddrW'(1);
    end else if (node_switch) begin
      node_re_o    = 1'b1;
      node_raddr_o = node_index_q + NodeAddrW'(2);
    end
  end

  // PARTIAL SUMS
  assign ps_load_o        = rsp_done && !rsp_none_i && last_leaf && !node_q.last;
  assign ps_load_small_o  = small_node;
  assign ps_level_o       = state_q == SeqCombine;
  assign ps_level_stage_o = level_q;
  assign ps_write_o       = state_q == SeqDescend && ps_pending_q;
  assign ps_write_stage_o = top_q;

  assign final_o          = state_q == SeqFinal;
  assign busy_o           = state_q != SeqIdle;

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SeqIdle;
      node_q       <= '0;
      next_q       <= '0;
      next_load_q  <= 1'b0;
      node_index_q <= '0;
      stage_q      <= '0;
      first_step_q <= 1'b0;
      leaf_q       <= '0;
      level_q      <= '0;
      top_q        <= '0;
      ps_pending_q <= 1'b0;
      copies_q     <= '0;
    end else if (cancel_i) begin
      state_q      <= SeqIdle;
      next_load_q  <= 1'b0;
      ps_pending_q <= 1'b0;
      copies_q     <= '0;
    end else begin
      next_load_q <= node_re_o && state_q != SeqIdle;
      if (next_load_q) next_q <= node_rdata_i;
      if (ps_write_o) ps_pending_q <= 1'b0;

      case (state_q)
        SeqIdle: begin
          if (start_i) state_q <= SeqFirst;
        end

        SeqFirst: begin
          node_q       <= node_rdata_i;
          node_index_q <= '0;
          stage_q      <= n_log2_i;
          first_step_q <= 1'b1;
          leaf_q       <= '0;
          copies_q     <= (node_rdata_i.size_log2 == n_log2_i) ? 2'd2 : 2'd0;
          state_q      <= SeqDescend;
        end

        SeqDescend: begin
          if (cmd_ready_i && copies_q != '0) begin
            copies_q <= copies_q - 1'b1;
          end else if (cmd_ready_i) begin
            first_step_q <= 1'b0;
            stage_q      <= stage_q - 1'b1;
            if (stage_q == stop_stage) state_q <= SeqPass;
          end
        end

        SeqPass: begin
          if (pass_valid_o && pass_ready_i) state_q <= SeqResponse;
        end

        SeqResponse: begin
          if (rsp_valid_i) begin
            if (rsp_none_i || (last_leaf && node_q.last)) begin
              state_q <= SeqFinal;
            end else if (!last_leaf) begin
              leaf_q  <= leaf_q + 1'b1;
              state_q <= SeqPass;
            end else begin
              node_q       <= next_q;
              node_index_q <= node_index_q + 1'b1;
              leaf_q       <= '0;
              first_step_q <= 1'b1;
              stage_q      <= NLog2W'(next_top) + 1'b1;
              top_q        <= next_top;
              level_q      <= StageW'(size_log2);
              ps_pending_q <= 1'b1;
              state_q      <= (next_top > StageW'(size_log2)) ? SeqCombine : SeqDescend;
            end
          end
        end

        SeqCombine: begin
          level_q <= level_q + 1'b1;
          if (level_q + 1'b1 == top_q) state_q <= SeqDescend;
        end

        SeqFinal: state_q <= SeqResult;

        SeqResult: begin
          if (result_valid_i) state_q <= SeqIdle;
        end

        default: state_q <= SeqIdle;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  cmd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cancel_i) cmd_valid_o && !cmd_ready_i
      |=> cmd_valid_o && $stable(
      cmd_o
  ));

  pass_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cancel_i) pass_valid_o &&
      !pass_ready_i |=> pass_valid_o && $stable(
      pass_kind_o
  ) && $stable(
      pass_leaf_o
  ));

  step_in_tree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_o |->
      stage_q <= n_log2_i && stage_q >= stop_stage);

  next_node_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) node_switch |->
      NIndexW'(next_q.leaf) == node_end + 1'b1);

  final_after_idle_engine_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_o |-> engine_idle_i);

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == SeqIdle);
`endif

endmodule
