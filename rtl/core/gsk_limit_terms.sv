// Limit terms, step sums and CRC gate that the path controller reads ahead of each pass.
module gsk_limit_terms #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NumSteps = Cfg.NMaxLog2 + 1,
    localparam int unsigned NIndexW = gsk_pkg::NIndexW,
    localparam int unsigned CrcGateW = gsk_pkg::CrcGateW,
    localparam int unsigned LimitProductW = gsk_core_pkg::LimitProductW,
    localparam int unsigned LimitStepW = gsk_core_pkg::LimitStepW,
    localparam int unsigned LimitW = gsk_core_pkg::LimitW,
    localparam int unsigned LimitLeafW = gsk_core_pkg::LimitLeafW
) (
    input  logic                                               clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                               start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the limit fields of the task are read here.
    input  gsk_pkg::gsk_task_t                                 start_task_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                               cancel_i,
    input  logic                                               running_i,
    input  logic                                               fork_start_i,
    input  logic               [      NIndexW-1:0]             pass_leaf_i,
    input  logic               [       LimitW-1:0]             limit_i,
    output logic                                               limit_on_o,
    output logic                                               setup_last_o,
    output logic                                               setup_done_o,
    output logic               [LimitProductW-1:0]             base_product_o,
    output logic               [LimitProductW-1:0]             start_o,
    output logic               [   LimitStepW-1:0]             step_o,
    output logic               [     CrcGateW-1:0]             gate_o,
    output logic                                               tail_o,
    output logic               [     NumSteps-1:0][LimitW-1:0] step_limit_o,
    output logic                                               pre_valid_o,
    output logic               [      NIndexW-1:0]             pre_leaf_o,
    output logic               [       LimitW-1:0]             pre_limit_o
);

  import gsk_pkg::*;
  import gsk_core_pkg::*;

  localparam int unsigned GateShift = 4;

  // TASK SETTINGS
  // A single path runs without the limit and the gate, so that L = 1 decodes as SC does.
  // The gate lets a noise path through its CRC bits, so it runs only beside the limit.
  logic              limit_on_q;
  logic [NLog2W-1:0] n_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_on_q <= 1'b0;
      n_log2_q   <= '0;
    end else if (start_i && !cancel_i) begin
      limit_on_q <= start_task_i.limit_enable && start_task_i.list_log2 != '0;
      n_log2_q   <= start_task_i.n_log2;
    end
  end

  assign limit_on_o = limit_on_q;

  // SETUP
  // Start, step and gate are products of S and a descriptor factor. The multiplies take a
  // stage of their own and the shifts another, and passes wait until both have finished.
  logic [       ScaleW-1:0] scale_q;
  logic [      FactorW-1:0] base_factor_q;
  logic [      FactorW-1:0] slope_factor_q;
  logic [      FactorW-1:0] gate_factor_q;
  logic [              2:0] setup_q;
  logic                     setup_done_q;
  logic [LimitProductW-1:0] base_product_q;
  logic [LimitProductW-1:0] slope_product_q;
  logic [LimitProductW-1:0] gate_product_q;
  logic [LimitProductW-1:0] start_q;  // 1/256 metric units
  logic [   LimitStepW-1:0] step_q;
  logic [LimitProductW-1:0] gate_wide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q      <= '0;
      setup_done_q <= 1'b0;
    end else if (cancel_i) begin
      setup_q      <= '0;
      setup_done_q <= 1'b0;
    end else if (start_i) begin
      setup_q      <= 3'b001;
      setup_done_q <= 1'b0;
    end else begin
      setup_q <= {setup_q[1:0], 1'b0};
      if (setup_q[1]) setup_done_q <= 1'b1;
    end
  end

  assign gate_wide = gate_product_q >> (n_log2_q + NLog2W'(GateShift));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      scale_q        <= start_task_i.scale;
      base_factor_q  <= start_task_i.base_factor;
      slope_factor_q <= start_task_i.slope_factor;
      gate_factor_q  <= start_task_i.gate_factor;
    end
    if (setup_q[0]) begin
      base_product_q  <= LimitProductW'(scale_q) * LimitProductW'(base_factor_q);
      slope_product_q <= LimitProductW'(scale_q) * LimitProductW'(slope_factor_q);
      gate_product_q  <= LimitProductW'(scale_q) * LimitProductW'(gate_factor_q);
    end
    if (setup_q[1]) begin
      start_q <= base_product_q;
      step_q  <= LimitStepW'(slope_product_q >> n_log2_q);
    end
  end

  assign setup_last_o   = setup_q[1];
  assign setup_done_o   = setup_done_q;
  assign base_product_o = base_product_q;
  assign start_o        = start_q;
  assign step_o         = step_q;

  // CRC GATE AND TAIL
  // No path forks after the A-th payload bit, so the CRC bits from there on keep the hard
  // rule. The gate register itself is cleared after that bit's pass, which keeps the gate
  // compare of the CRC stage at the flops.
  logic [CrcGateW-1:0] gate_q;
  logic [      AW-1:0] payload_end_q;  // A
  logic [      AW-1:0] payload_count_q;  // payload bits decided
  logic                payload_last;
  logic                tail;

  assign payload_last = fork_start_i && payload_count_q + AW'(1) == payload_end_q;
  assign tail         = payload_count_q == payload_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_end_q   <= '0;
      payload_count_q <= '0;
    end else if (start_i) begin
      payload_end_q   <= start_task_i.a;
      payload_count_q <= '0;
    end else if (fork_start_i) begin
      payload_count_q <= payload_count_q + AW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= '0;
    end else if (setup_q[1]) begin
      gate_q <= (!limit_on_q || tail) ? '0 :
                (gate_wide > LimitProductW'(CrcGateMax)) ? CrcGateW'(CrcGateMax) :
                                                           CrcGateW'(gate_wide);
    end else if (payload_last) begin
      gate_q <= '0;
    end
  end

  assign gate_o = gate_q;
  assign tail_o = tail;

  // STEP SUMS
  // The limit of a pass that covers 2^k leaves is the running limit plus step << k. The sums
  // trail the running value by a cycle.
  limit_t [NumSteps-1:0] step_limit_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < NumSteps; k++) begin
      step_limit_q[k] <= limit_i + (LimitW'(step_q) << k);
    end
  end

  assign step_limit_o = step_limit_q;

  // GENERAL PIPELINE
  // Start + step (j + 1) for a leaf that no step reaches, three cycles after the leaf.
  logic   [           2:0]              pre_valid_q;
  logic   [           2:0][NIndexW-1:0] pre_leaf_q;
  logic   [LimitLeafW-1:0]              pre_span_q;  // j + 1
  limit_t                               pre_product_q;
  limit_t                               pre_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= '0;
    end else if (start_i || cancel_i) begin
      pre_valid_q <= '0;
    end else begin
      pre_valid_q <= {pre_valid_q[1:0], running_i && setup_done_q};
    end
  end

  always_ff @(posedge clk_i) begin
    pre_leaf_q    <= {pre_leaf_q[1:0], pass_leaf_i};
    pre_span_q    <= LimitLeafW'(pass_leaf_i) + LimitLeafW'(1);
    pre_product_q <= LimitW'(step_q) * LimitW'(pre_span_q);
    pre_limit_q   <= LimitW'(start_q) + pre_product_q;
  end

  assign pre_valid_o = pre_valid_q[2];
  assign pre_leaf_o  = pre_leaf_q[2];
  assign pre_limit_o = pre_limit_q;

`ifndef SYNTHESIS
`ifndef FORMAL
  // ASSERTIONS
  // Rule checks written from the formulas, not from the registered terms.
  longint gate_formula;

  always_comb begin
    gate_formula = (longint'(scale_q) * longint'(gate_factor_q)) >> (32'(n_log2_q) + GateShift);
    if (gate_formula > longint'(CrcGateMax)) gate_formula = longint'(CrcGateMax);
  end

  scale_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |->
      32'(start_task_i.scale) <= RecLlrMax * (1 << start_task_i.n_log2));
  setup_formula_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_q[2] |->
      longint'(start_q) == longint'(scale_q) * longint'(base_factor_q) &&
      longint'(step_q) == (longint'(scale_q) * longint'(slope_factor_q)) >> n_log2_q);
  gate_formula_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_q[2] && limit_on_q && !tail |->
      longint'(gate_q) == gate_formula);
`endif
`endif

endmodule
