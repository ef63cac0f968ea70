// Early-termination limit, CRC gate and metric headroom of the path controller.
module gsk_path_limit #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NIndexW = gsk_pkg::NIndexW,
    localparam int unsigned NLog2W = gsk_pkg::NLog2W,
    localparam int unsigned OffsetW = gsk_pkg::OffsetW,
    localparam int unsigned MetricW = gsk_pkg::MetricW,
    localparam int unsigned CrcGateW = gsk_pkg::CrcGateW,
    localparam int unsigned LimitW = gsk_pkg::ScaleW + gsk_pkg::FactorW + 2
) (
    input  logic                              clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tag, slots, RNTIs and K of the task belong to the path controller and the core.
    input  gsk_pkg::gsk_task_t                start_task_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              cancel_i,
    input  logic                              running_i,
    input  logic                              pass_accept_i,
    input  logic               [ NIndexW-1:0] pass_leaf_i,
    input  logic                              fork_start_i,
    input  logic               [ OffsetW-1:0] offset_i,
    output logic                              setup_done_o,
    output logic                              limit_ready_o,
    output logic                              limit_on_o,
    output logic               [  LimitW-1:0] limit_o,
    output logic               [CrcGateW-1:0] gate_o,
    output logic                              tail_o,
    output logic                              headroom_all_o,
    output logic                              headroom_none_o,
    output logic               [ MetricW-1:0] headroom_low_o
);

  import gsk_pkg::*;

  localparam logic [MetricW-1:0] MetricMax = '1;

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

  // LIMIT SETUP
  // Start, step and gate are products of S and a descriptor factor. The multiplies take a
  // stage of their own and the shifts another, and passes wait until both have finished.
  localparam int unsigned ProductW = ScaleW + FactorW;
  localparam int unsigned StepW = 14;  // S is at most 63 N, so the step is at most 63 x 255
  localparam int unsigned GateShift = 4;

  logic [  ScaleW-1:0] scale_q;
  logic [ FactorW-1:0] base_factor_q;
  logic [ FactorW-1:0] slope_factor_q;
  logic [ FactorW-1:0] gate_factor_q;
  logic [         2:0] setup_q;
  logic                setup_done_q;
  logic [ProductW-1:0] base_product_q;
  logic [ProductW-1:0] slope_product_q;
  logic [ProductW-1:0] gate_product_q;
  logic [ProductW-1:0] start_q;  // 1/256 metric units
  logic [   StepW-1:0] step_q;
  logic [ProductW-1:0] gate_wide;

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

  assign setup_done_o = setup_done_q;
  assign gate_wide    = gate_product_q >> (n_log2_q + NLog2W'(GateShift));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      scale_q        <= start_task_i.scale;
      base_factor_q  <= start_task_i.base_factor;
      slope_factor_q <= start_task_i.slope_factor;
      gate_factor_q  <= start_task_i.gate_factor;
    end
    if (setup_q[0]) begin
      base_product_q  <= ProductW'(scale_q) * ProductW'(base_factor_q);
      slope_product_q <= ProductW'(scale_q) * ProductW'(slope_factor_q);
      gate_product_q  <= ProductW'(scale_q) * ProductW'(gate_factor_q);
    end
    if (setup_q[1]) begin
      start_q <= base_product_q;
      step_q  <= StepW'(slope_product_q >> n_log2_q);
    end
  end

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
  assign tail_o       = tail;
  assign gate_o       = gate_q;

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
                (gate_wide > ProductW'(CrcGateMax)) ? CrcGateW'(CrcGateMax) : CrcGateW'(gate_wide);
    end else if (payload_last) begin
      gate_q <= '0;
    end
  end

  // RUNNING LIMIT
  // The limit of a pass ending at leaf j is start + step (j + 1) in 1/256 metric units. Passes
  // of the node list advance by a power of two, so the limit is kept as a running value and
  // the next pass picks one of the precomputed steps. Any other leaf waits for the multiplier
  // pipeline below, which holds the pass for up to three cycles.
  localparam int unsigned HeadW = OffsetW + 1;  // limit >> 8 less the offset, signed
  localparam int unsigned NumSteps = Cfg.NMaxLog2 + 1;
  localparam int unsigned LeafW = NIndexW + 2;

  typedef logic [LimitW-1:0] limit_t;
  typedef logic signed [HeadW-1:0] head_t;

  limit_t                limit_q;  // limit at the leaf before next_leaf_q
  logic   [   LeafW-1:0] next_leaf_q;
  limit_t [NumSteps-1:0] step_limit_q;
  logic                  step_fits;

  assign limit_o = limit_q;

  // A step of 2^k ends at next_leaf_q + 2^k - 1, so the leaf is matched by equality alone.
  // Whether a step can match at all is registered beside its end, which leaves one compare
  // between pass_leaf_i and pass_ready_o. The steps trail the running value by a cycle, and
  // an end past the last leaf index never matches.
  logic [NumSteps-1:0][  LeafW-1:0] step_end;
  logic [NumSteps-1:0][NIndexW-1:0] step_end_q;
  logic [NumSteps-1:0]              step_open_q;
  logic [NumSteps-1:0]              step_match;

  always_comb begin
    for (int unsigned k = 0; k < NumSteps; k++) begin
      step_end[k] = next_leaf_q + LeafW'((1 << k) - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < NumSteps; k++) begin
      step_limit_q[k] <= limit_q + (LimitW'(step_q) << k);
      step_end_q[k]   <= NIndexW'(step_end[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_open_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumSteps; k++) begin
        step_open_q[k] <= !(setup_q[1] || pass_accept_i) && step_end[k][LeafW-1:NIndexW] == '0;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumSteps; k++) begin
      step_match[k] = step_open_q[k] && pass_leaf_i == step_end_q[k];
    end
  end

  assign step_fits = step_match != '0;

  // GENERAL LIMIT PIPELINE
  logic   [      2:0]              pre_valid_q;
  logic   [      2:0][NIndexW-1:0] pre_leaf_q;
  logic   [LeafW-1:0]              pre_span_q;  // j + 1
  limit_t                          pre_product_q;
  limit_t                          pre_limit_q;
  logic                            pre_hit;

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
    pre_span_q    <= LeafW'(pass_leaf_i) + LeafW'(1);
    pre_product_q <= LimitW'(step_q) * LimitW'(pre_span_q);
    pre_limit_q   <= LimitW'(start_q) + pre_product_q;
  end

  assign pre_hit       = pre_valid_q[2] && pre_leaf_q[2] == pass_leaf_i;
  assign limit_ready_o = setup_done_q && (!limit_on_q || step_fits || pre_hit);

  // HEADROOM OF THE ACCEPTED PASS
  // Floor of the limit minus the offset, one subtractor per source ahead of the select.
  head_t  [NumSteps-1:0] step_head;
  head_t                 pre_head;
  head_t                 pick_head;
  limit_t                pick_limit;

  always_comb begin
    for (int unsigned k = 0; k < NumSteps; k++) begin
      step_head[k] = HeadW'(step_limit_q[k] >> LimitFraction) - HeadW'({1'b0, offset_i});
    end
    pre_head   = HeadW'(pre_limit_q >> LimitFraction) - HeadW'({1'b0, offset_i});
    pick_head  = pre_head;
    pick_limit = pre_limit_q;
    if (step_fits) begin
      pick_head  = '0;
      pick_limit = '0;
      for (int unsigned k = 0; k < NumSteps; k++) begin
        if (step_match[k]) begin
          pick_head |= step_head[k];
          pick_limit |= step_limit_q[k];
        end
      end
    end
  end

  head_t head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q     <= '0;
      next_leaf_q <= '0;
      head_q      <= '0;
    end else if (setup_q[1]) begin
      limit_q     <= LimitW'(base_product_q);
      next_leaf_q <= '0;
    end else if (pass_accept_i && limit_on_q) begin
      limit_q     <= pick_limit;
      next_leaf_q <= LeafW'(pass_leaf_i) + 1'b1;
      head_q      <= pick_head;
    end
  end

  // The headroom is at most 2^17, far below the saturated absolute metric, so a saturated
  // path never passes. Without the limit every path passes.
  assign headroom_all_o  = !limit_on_q || (!head_q[HeadW-1] && head_q >= HeadW'(MetricMax));
  assign headroom_none_o = head_q[HeadW-1];
  assign headroom_low_o  = head_q[MetricW-1:0];

`ifndef SYNTHESIS
`ifndef FORMAL
  // ASSERTIONS
  // Rule checks written from the formulas, not from the running value.
  longint limit_formula;
  longint gate_formula;

  always_comb begin
    gate_formula = (longint'(scale_q) * longint'(gate_factor_q)) >> (32'(n_log2_q) + GateShift);
    if (gate_formula > longint'(CrcGateMax)) gate_formula = longint'(CrcGateMax);
    limit_formula = longint'(start_q) + longint'(step_q) * (longint'(pass_leaf_i) + 1);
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
  no_pass_in_setup_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_accept_i |-> setup_done_q);
  limit_formula_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_accept_i && limit_on_q |->
      longint'(pick_limit) == limit_formula);
  limit_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_accept_i && step_fits |->
      pick_limit >= limit_q);
`endif
`endif

endmodule
