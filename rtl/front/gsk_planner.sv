// Frozen-set and node planner shared by the decoder cores.
module gsk_planner #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type plan_req_t = gsk_pkg::gsk_plan_req_t,
    parameter type plan_wr_t = gsk_pkg::gsk_plan_wr_t
) (
    input  logic                              clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              req_valid_i,
    output logic                              req_ready_o,
    input  plan_req_t                         req_i,
    output logic      [gsk_pkg::MaxCores-1:0] plan_wr_valid_o,
    output plan_wr_t                          plan_wr_o,
    output logic                              done_valid_o,
    output logic                              error_o
);

  import gsk_pkg::*;

  localparam int unsigned NMax = cfg_n_max(Cfg);

  typedef enum logic [1:0] {
    StIdle,
    StPlan,
    StHeader,
    StDone
  } state_e;

  state_e state_q;
  plan_req_t req_q;
  logic start_q;
  logic nodes_started_q;

  assign req_ready_o = state_q == StIdle;

  // JOB CONTROL
  logic walk_done;
  logic rank_valid;
  logic crc_init_valid;
  logic nodes_done;
  logic info_done;
  logic [KW:0] info_written_q;
  logic nodes_start;

  assign info_done = info_written_q == (KW + 1)'(req_q.k);
  assign nodes_start = state_q == StPlan && !start_q && !nodes_started_q && walk_done && rank_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      start_q <= 1'b0;
      nodes_started_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (req_valid_i) begin
            state_q <= StPlan;
            start_q <= 1'b1;
            nodes_started_q <= 1'b0;
          end
        end
        StPlan: begin
          if (nodes_start) nodes_started_q <= 1'b1;
          if (nodes_started_q && nodes_done && info_done && crc_init_valid) state_q <= StHeader;
        end
        StHeader: state_q <= StDone;
        default:  state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i && req_ready_o) req_q <= req_i;
  end

  // INFORMATION ENTRIES
  logic entry_valid;
  logic [KW-1:0] entry_index;
  gsk_info_t entry;
  logic [MaxK-1:0] rank_crc;
  logic [DciCrcLen-1:0] crc_init;

  gsk_plan_info u_info (
      .clk_i,
      .rst_ni,
      .start_i         (start_q),
      .k_i             (req_q.k),
      .a_i             (req_q.a),
      .entry_valid_o   (entry_valid),
      .entry_index_o   (entry_index),
      .entry_o         (entry),
      .rank_valid_o    (rank_valid),
      .rank_crc_o      (rank_crc),
      .crc_init_valid_o(crc_init_valid),
      .crc_init_o      (crc_init)
  );

  // INFORMATION POSITIONS
  logic [NMax-1:0] info_mask;

  gsk_plan_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i,
      .rst_ni,
      .start_i (start_q),
      .n_log2_i(req_q.n_log2),
      .k_i     (req_q.k),
      .e_i     (req_q.e),
      .mode_i  (req_q.mode),
      .done_o  (walk_done),
      .info_o  (info_mask)
  );

  // NODE LIST
  logic node_valid;
  logic node_ready;
  gsk_node_t node;
  logic [NodeAddrW-1:0] node_index;
  logic [NodeAddrW:0] num_nodes;
  logic overflow;

  gsk_plan_nodes #(
      .Cfg(Cfg)
  ) u_nodes (
      .clk_i,
      .rst_ni,
      .start_i     (nodes_start),
      .n_log2_i    (req_q.n_log2),
      .info_i      (info_mask),
      .rank_crc_i  (rank_crc),
      .node_valid_o(node_valid),
      .node_ready_i(node_ready),
      .node_o      (node),
      .node_index_o(node_index),
      .done_o      (nodes_done),
      .num_nodes_o (num_nodes),
      .overflow_o  (overflow)
  );

  // Information entries never wait, so nodes take the free cycles
  assign node_ready = !entry_valid;

  // PLAN SLOT WRITES
  // Information entries go first and the header last, in the cycle that done_valid_o is
  // asserted, so a slot is never used before its header is written.
  logic wr_valid_q;
  plan_wr_t wr_q;
  logic done_q;
  logic error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      info_written_q <= '0;
      done_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      wr_valid_q <= entry_valid || node_valid || state_q == StHeader;
      done_q <= state_q == StHeader;
      error_q <= state_q == StHeader && overflow;
      if (start_q) info_written_q <= '0;
      else if (entry_valid) info_written_q <= info_written_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_q <= '0;
    wr_q.slot <= req_q.slot;
    if (entry_valid) begin
      wr_q.sel  <= PlanWrInfo;
      wr_q.addr <= NodeAddrW'(entry_index);
      wr_q.info <= entry;
    end else if (node_valid) begin
      wr_q.sel  <= PlanWrNode;
      wr_q.addr <= node_index;
      wr_q.node <= node;
    end else begin
      wr_q.sel <= PlanWrHeader;
      wr_q.header.n_log2 <= req_q.n_log2;
      wr_q.header.k <= req_q.k;
      wr_q.header.a <= req_q.a;
      wr_q.header.num_nodes <= num_nodes;
      wr_q.header.crc_init <= crc_init;
    end
  end

  assign plan_wr_valid_o = wr_valid_q ? req_q.core : '0;
  assign plan_wr_o = wr_q;
  assign done_valid_o = done_q;
  assign error_o = error_q;

`ifndef SYNTHESIS
  one_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_ready_o |-> $onehot(
      req_i.core
  ) && int'(req_i.core) < (1 << Cfg.NumCores));
  dci_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && req_ready_o |-> int'(req_i.k) == int'(req_i.a) + DciCrcLen &&
      int'(req_i.k) <= MaxK && req_i.n_log2 <= NLog2W'(Cfg.NMaxLog2) &&
      int'(req_i.k) <= (1 << req_i.n_log2));
  node_list_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !error_o);
  no_write_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StHeader |-> !entry_valid && !node_valid);
  req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i);
`endif

endmodule
