// Path metrics, fork selection, index assignment, CRC checks and final selection of one core.
module gsk_path_ctrl #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned NIndexW = gsk_pkg::NIndexW,
    localparam int unsigned PenaltyW = gsk_pkg::PenaltyW,
    localparam int unsigned DciCrcLen = gsk_pkg::DciCrcLen
) (
    input  logic                                                       clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                       start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tag, slots and K of the task belong to the datapath and the core.
    input  gsk_pkg::gsk_task_t                                         start_task_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         [DciCrcLen-1:0]               start_crc_init_i,
    input  logic                                                       cancel_i,
    input  logic                                                       pass_valid_i,
    output logic                                                       pass_ready_o,
    input  gsk_core_pkg::gsk_pass_kind_e                               pass_kind_i,
    input  gsk_pkg::gsk_info_t                                         pass_info_i,
    input  logic                         [  NIndexW-1:0]               pass_leaf_i,
    input  logic                         [ NumPaths-1:0]               pass_hd_i,
    input  logic                         [ NumPaths-1:0][PenaltyW-1:0] pass_base_i,
    input  logic                         [ NumPaths-1:0][PenaltyW-1:0] pass_flip_i,
    output logic                                                       rsp_valid_o,
    output logic                         [ NumPaths-1:0][   PathW-1:0] rsp_parent_o,
    output logic                         [ NumPaths-1:0]               rsp_bit_o,
    output logic                         [ NumPaths-1:0]               rsp_active_o,
    output logic                                                       rsp_none_o,
    input  logic                                                       final_i,
    output logic                                                       result_valid_o,
    output gsk_pkg::gsk_task_result_t                                  result_o,
    output logic                         [ NumPaths-1:0]               active_o
);

  import gsk_pkg::*;
  import gsk_core_pkg::*;

  localparam int unsigned NumForks = 2 * NumPaths;
  localparam int unsigned SumW = MetricW + 3;  // metric plus two penalties, unsaturated
  localparam int unsigned CountW = $clog2(NumPaths + 1);
  localparam logic [MetricW-1:0] MetricMax = '1;

  typedef logic [MetricW-1:0] metric_t;

  // TASK STATE
  logic                          running_q;
  logic                          in_flight_q;
  logic [    PathW:0]            list_size_q;
  logic [NumRnti-1:0][RntiW-1:0] rnti_q;
  logic [OffsetW-1:0]            offset_q;
  logic [NIndexW-1:0]            et_index_q;
  logic                          limit_ready;
  logic                          pass_accept;

  assign pass_ready_o = running_q && !in_flight_q && limit_ready;
  assign pass_accept  = pass_valid_i && pass_ready_o;

  // PER-PATH STATE
  logic    [NumPaths-1:0]                active_q;
  metric_t [NumPaths-1:0]                metric_q;
  logic    [NumPaths-1:0][  NumRnti-1:0] mask_q;
  logic    [NumPaths-1:0][DciCrcLen-1:0] crc_q;  // datapath state, loaded at start
  logic    [NumPaths-1:0][     MaxA-1:0] payload_q;  // a_i at bit i

  assign active_o = active_q;

  // PASS INPUT REGISTER
  // Held until the next pass, so later stages read the pass fields from here. The node
  // unit holds the per-path fields in the same way.
  gsk_pass_kind_e               kind_q;
  gsk_info_t                    info_q;
  logic           [NIndexW-1:0] leaf_q;
  logic                         fork_start_q;
  logic                         plain_start_q;

  always_ff @(posedge clk_i) begin
    if (pass_accept) begin
      kind_q <= pass_kind_i;
      info_q <= pass_info_i;
      leaf_q <= pass_leaf_i;
    end
  end

  // LIMIT TERMS
  // Keep the accept cycle in this module. The terms module drives its outputs from flops and
  // takes pass_leaf_i only into flops, because each module is synthesized on its own and a
  // path that crossed the boundary twice would not be restructured.
  localparam int unsigned NumSteps = Cfg.NMaxLog2 + 1;
  localparam int unsigned HeadW = OffsetW + 1;  // limit >> 8 less the offset, signed

  typedef logic signed [HeadW-1:0] head_t;

  logic                       limit_on;
  logic                       setup_last;
  logic                       setup_done;
  logic   [LimitProductW-1:0] base_product;
  logic   [LimitProductW-1:0] limit_start;
  logic   [   LimitStepW-1:0] limit_step;
  logic   [     CrcGateW-1:0] gate;
  logic                       tail;
  limit_t [     NumSteps-1:0] step_limit;
  logic                       pre_valid;
  logic   [      NIndexW-1:0] pre_leaf;
  limit_t                     pre_limit;
  limit_t                     limit_q;  // limit at the leaf before next_leaf_q
  logic   [   LimitLeafW-1:0] next_leaf_q;

  gsk_limit_terms #(
      .Cfg(Cfg)
  ) u_terms (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .start_task_i  (start_task_i),
      .cancel_i      (cancel_i),
      .running_i     (running_q),
      .fork_start_i  (fork_start_q),
      .pass_leaf_i   (pass_leaf_i),
      .limit_i       (limit_q),
      .limit_on_o    (limit_on),
      .setup_last_o  (setup_last),
      .setup_done_o  (setup_done),
      .base_product_o(base_product),
      .start_o       (limit_start),
      .step_o        (limit_step),
      .gate_o        (gate),
      .tail_o        (tail),
      .step_limit_o  (step_limit),
      .pre_valid_o   (pre_valid),
      .pre_leaf_o    (pre_leaf),
      .pre_limit_o   (pre_limit)
  );

  // PASS LIMIT
  // The limit of a pass ending at leaf j is start + step (j + 1) in 1/256 metric units. Passes
  // of the node list advance by a power of two, so the limit is kept as a running value and
  // the next pass picks one of the precomputed steps. Any other leaf waits for the multiplier
  // pipeline, which holds the pass for up to three cycles.
  logic [NumSteps-1:0]                 step_match;
  logic                                step_fits;
  logic                                pre_hit;

  // A step of 2^k ends at next_leaf_q + 2^k - 1, so the leaf is matched by equality alone.
  // Whether a step can match at all is registered beside its end, which leaves one compare
  // between pass_leaf_i and pass_ready_o. The ends trail the running value by a cycle, and an
  // end past the last leaf index never matches. The open flags take pass_accept, so the ends
  // and flags stay here, beside the match.
  logic [NumSteps-1:0][LimitLeafW-1:0] step_end;
  logic [NumSteps-1:0][   NIndexW-1:0] step_end_q;
  logic [NumSteps-1:0]                 step_open_q;

  always_comb begin
    for (int unsigned k = 0; k < NumSteps; k++) begin
      step_end[k] = next_leaf_q + LimitLeafW'((1 << k) - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < NumSteps; k++) begin
      step_end_q[k] <= NIndexW'(step_end[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_open_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumSteps; k++) begin
        step_open_q[k] <= !(setup_last || pass_accept) && step_end[k][LimitLeafW-1:NIndexW] == '0;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumSteps; k++) begin
      step_match[k] = step_open_q[k] && pass_leaf_i == step_end_q[k];
    end
  end

  assign step_fits   = step_match != '0;
  assign pre_hit     = pre_valid && pre_leaf == pass_leaf_i;
  assign limit_ready = setup_done && (!limit_on || step_fits || pre_hit);

  // HEADROOM OF THE ACCEPTED PASS
  // Floor of the limit minus the offset, one subtractor per source ahead of the select.
  head_t  [NumSteps-1:0] step_head;
  head_t                 pre_head;
  head_t                 pick_head;
  limit_t                pick_limit;

  always_comb begin
    for (int unsigned k = 0; k < NumSteps; k++) begin
      step_head[k] = HeadW'(step_limit[k] >> LimitFraction) - HeadW'({1'b0, offset_q});
    end
    pre_head   = HeadW'(pre_limit >> LimitFraction) - HeadW'({1'b0, offset_q});
    pick_head  = pre_head;
    pick_limit = pre_limit;
    if (step_fits) begin
      pick_head  = '0;
      pick_limit = '0;
      for (int unsigned k = 0; k < NumSteps; k++) begin
        if (step_match[k]) begin
          pick_head |= step_head[k];
          pick_limit |= step_limit[k];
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
    end else if (setup_last) begin
      limit_q     <= LimitW'(base_product);
      next_leaf_q <= '0;
    end else if (pass_accept && limit_on) begin
      limit_q     <= pick_limit;
      next_leaf_q <= LimitLeafW'(pass_leaf_i) + 1'b1;
      head_q      <= pick_head;
    end
  end

  // The headroom is at most 2^17, far below the saturated absolute metric, so a saturated
  // path never passes. Without the limit every path passes.
  logic    headroom_all;
  logic    headroom_none;
  metric_t headroom_low;

  assign headroom_all  = !limit_on || (!head_q[HeadW-1] && head_q >= HeadW'(MetricMax));
  assign headroom_none = head_q[HeadW-1];
  assign headroom_low  = head_q[MetricW-1:0];

  function automatic logic within_limit(logic [SumW-1:0] sum, logic all, logic none,
                                        metric_t headroom);
    return all || (!none && sum <= SumW'(headroom));
  endfunction

  function automatic metric_t saturate(logic [SumW-1:0] sum);
    return (sum > SumW'(MetricMax)) ? MetricMax : metric_t'(sum);
  endfunction

  // FORK STAGE 1: FORK METRICS
  logic                             fork_valid_q;
  logic [NumForks-1:0][MetricW-1:0] fork_metric_d;
  logic [NumForks-1:0][MetricW-1:0] fork_metric_q;
  logic [NumForks-1:0]              fork_eligible_d;
  logic [NumForks-1:0]              fork_eligible_q;

  always_comb begin
    for (int unsigned p = 0; p < NumPaths; p++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        logic [SumW-1:0] sum;
        sum = SumW'(metric_q[p]) + SumW'(pass_base_i[p]);
        if (pass_hd_i[p] != 1'(b)) sum += SumW'(pass_flip_i[p]);
        fork_metric_d[2*p+b] = saturate(sum);
        fork_eligible_d[2*p+b] = active_q[p] &&
            within_limit(sum, headroom_all, headroom_none, headroom_low);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fork_start_q) begin
      fork_metric_q   <= fork_metric_d;
      fork_eligible_q <= fork_eligible_d;
    end
  end

  // FORK STAGES 2 AND 3: SELECTION
  logic                                sorted_valid;
  logic    [NumForks-1:0]              sorted_survive;
  metric_t                             sorted_min;
  logic    [NumForks-1:0][MetricW-1:0] sorted_metric;

  gsk_sorter #(
      .Cfg(Cfg)
  ) u_sorter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (start_i || cancel_i),
      .valid_i     (fork_valid_q),
      .metric_i    (fork_metric_q),
      .eligible_i  (fork_eligible_q),
      .list_size_i (list_size_q),
      .valid_o     (sorted_valid),
      .survive_o   (sorted_survive),
      .min_metric_o(sorted_min),
      .metric_o    (sorted_metric)
  );

  // FORK STAGE 4: INDEX ASSIGNMENT
  logic    [NumPaths-1:0][PathW-1:0] assign_parent;
  logic    [NumPaths-1:0]            assign_bit;
  logic    [NumPaths-1:0]            assign_active;
  metric_t [NumPaths-1:0]            assign_metric;
  logic    [  CountW-1:0]            assign_split_count;

  gsk_path_assign #(
      .Cfg(Cfg)
  ) u_assign (
      .survive_i    (sorted_survive),
      .metric_i     (sorted_metric),
      .parent_o     (assign_parent),
      .bit_o        (assign_bit),
      .active_o     (assign_active),
      .metric_o     (assign_metric),
      .split_count_o(assign_split_count)
  );

  // PLAIN STAGE 1: PENALTY, CRC GATE AND LIMIT
  // Both penalties are compared at once, and the CRC outcome picks one of them late.
  logic                                plain_valid_q;
  logic    [NumPaths-1:0]              plain_decision;
  metric_t [NumPaths-1:0]              plain_metric_d;
  logic    [NumPaths-1:0]              plain_survive_d;
  logic    [NumPaths-1:0]              crc_keep;
  logic    [NumPaths-1:0]              crc_flip;
  logic    [NumPaths-1:0][NumRnti-1:0] crc_mask;

  for (genvar l = 0; l < NumPaths; l++) begin : g_crc_check
    gsk_crc_check u_crc_check (
        .crc_i      (crc_q[l]),
        .mask_i     (mask_q[l]),
        .rnti_i     (rnti_q),
        .crc_index_i(info_q.index),
        .decision_i (pass_hd_i[l]),
        .magnitude_i(pass_flip_i[l]),
        .gate_i     (gate),
        .keep_o     (crc_keep[l]),
        .flip_o     (crc_flip[l]),
        .mask_o     (crc_mask[l])
    );
  end

  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      logic [SumW-1:0] sum_hd;
      logic [SumW-1:0] sum_other;
      logic            within_hd;
      logic            within_other;
      logic            is_crc;
      sum_hd = SumW'(metric_q[l]) + SumW'(pass_base_i[l]);
      sum_other = SumW'(metric_q[l]) + SumW'(pass_base_i[l]) + SumW'(pass_flip_i[l]);
      within_hd = within_limit(sum_hd, headroom_all, headroom_none, headroom_low);
      within_other = within_limit(sum_other, headroom_all, headroom_none, headroom_low);
      is_crc = kind_q == PassCrc;
      plain_decision[l] = is_crc && (pass_hd_i[l] ^ crc_flip[l]);
      plain_metric_d[l] = saturate((is_crc && crc_flip[l]) ? sum_other : sum_hd);
      if (!is_crc) plain_survive_d[l] = active_q[l] && within_hd;
      else if (crc_flip[l]) plain_survive_d[l] = active_q[l] && within_other;
      else plain_survive_d[l] = active_q[l] && crc_keep[l] && within_hd;
    end
  end

  logic    [NumPaths-1:0]              plain_survive_q;
  metric_t [NumPaths-1:0]              plain_metric_q;
  logic    [NumPaths-1:0]              plain_bit_q;
  logic    [NumPaths-1:0][NumRnti-1:0] plain_mask_q;

  always_ff @(posedge clk_i) begin
    if (plain_start_q) begin
      plain_survive_q <= plain_survive_d;
      plain_metric_q  <= plain_metric_d;
      plain_bit_q     <= plain_decision;
      plain_mask_q    <= (kind_q == PassCrc) ? crc_mask : mask_q;
    end
  end

  // PLAIN STAGE 2: MINIMUM OVER SURVIVORS
  logic    [NumPaths-1:0][NumPaths-1:0] plain_ahead;
  metric_t                              plain_min_d;

  always_comb begin
    plain_min_d = '0;
    for (int unsigned i = 0; i < NumPaths; i++) begin
      for (int unsigned j = 0; j < NumPaths; j++) begin
        if (i == j || !plain_survive_q[j]) plain_ahead[i][j] = 1'b1;
        else if (i < j) plain_ahead[i][j] = plain_metric_q[i] <= plain_metric_q[j];
        else plain_ahead[i][j] = plain_metric_q[i] < plain_metric_q[j];
      end
      if (plain_survive_q[i] && (&plain_ahead[i])) plain_min_d |= plain_metric_q[i];
    end
  end

  // RESPONSE REGISTER
  // Both pipelines load one set of flops, so the response and the state update start at flops.
  logic                                apply_valid;
  logic                                apply_fork;
  logic    [NumPaths-1:0][  PathW-1:0] apply_parent;
  logic    [NumPaths-1:0]              apply_bit;
  logic    [NumPaths-1:0]              apply_active;
  metric_t [NumPaths-1:0]              apply_metric;
  metric_t                             apply_min;
  logic    [NumPaths-1:0][NumRnti-1:0] apply_mask;  // masks after a CRC bit
  logic    [  CountW-1:0]              apply_split_count;
  logic                                apply_none;

  always_ff @(posedge clk_i) begin
    if (sorted_valid) begin
      apply_parent      <= assign_parent;
      apply_bit         <= assign_bit;
      apply_active      <= assign_active;
      apply_metric      <= assign_metric;
      apply_min         <= sorted_min;
      apply_split_count <= assign_split_count;
    end else if (plain_valid_q) begin
      for (int unsigned l = 0; l < NumPaths; l++) apply_parent[l] <= PathW'(l);
      apply_bit         <= plain_bit_q;
      apply_active      <= plain_survive_q;
      apply_metric      <= plain_metric_q;
      apply_min         <= plain_min_d;
      apply_mask        <= plain_mask_q;
      apply_split_count <= '0;
    end
  end

  assign apply_none   = !(|apply_active);
  assign rsp_valid_o  = apply_valid;
  assign rsp_parent_o = apply_parent;
  assign rsp_bit_o    = apply_bit;
  assign rsp_active_o = apply_active;
  assign rsp_none_o   = apply_valid && apply_none;

  // A list size above the build's is cut to the build's.
  localparam int unsigned MaxListLog2 = $clog2(NumPaths);
  localparam bit ListCanExceed = (2 ** ListW) - 1 > MaxListLog2;

  logic [PathW:0] list_size;
  logic           list_too_large;

  if (ListCanExceed) begin : g_list_clamp
    assign list_too_large = 32'(start_task_i.list_log2) > MaxListLog2;
  end else begin : g_list_fits
    assign list_too_large = 1'b0;
  end

  assign list_size = list_too_large ? (PathW + 1)'(NumPaths) :
                                      (PathW + 1)'(1) << start_task_i.list_log2;

  // PIPELINE CONTROL
  logic flush;
  assign flush = start_i || cancel_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q   <= 1'b0;
      fork_start_q  <= 1'b0;
      plain_start_q <= 1'b0;
      fork_valid_q  <= 1'b0;
      plain_valid_q <= 1'b0;
      apply_valid   <= 1'b0;
      apply_fork    <= 1'b0;
    end else if (flush) begin
      in_flight_q   <= 1'b0;
      fork_start_q  <= 1'b0;
      plain_start_q <= 1'b0;
      fork_valid_q  <= 1'b0;
      plain_valid_q <= 1'b0;
      apply_valid   <= 1'b0;
      apply_fork    <= 1'b0;
    end else begin
      fork_start_q  <= pass_accept && pass_kind_i == PassInfo;
      plain_start_q <= pass_accept && pass_kind_i != PassInfo;
      fork_valid_q  <= fork_start_q;
      plain_valid_q <= plain_start_q;
      apply_valid   <= sorted_valid || plain_valid_q;
      apply_fork    <= sorted_valid;
      if (pass_accept) in_flight_q <= 1'b1;
      else if (apply_valid) in_flight_q <= 1'b0;
    end
  end

  // TASK CONTROL AND NORMALIZATION
  logic [OffsetW:0] offset_sum;
  assign offset_sum = (OffsetW + 1)'(offset_q) + (OffsetW + 1)'(apply_min);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      list_size_q <= '0;
      rnti_q      <= '0;
      offset_q    <= '0;
      et_index_q  <= '0;
      active_q    <= '0;
      metric_q    <= '0;
      mask_q      <= '0;
    end else if (cancel_i) begin
      running_q <= 1'b0;
      offset_q  <= '0;
      active_q  <= '0;
      metric_q  <= '0;
      mask_q    <= '0;
    end else if (start_i) begin
      running_q   <= 1'b1;
      list_size_q <= list_size;
      rnti_q      <= start_task_i.rnti;
      offset_q    <= '0;
      et_index_q  <= NIndexW'(1) << start_task_i.n_log2;
      active_q    <= NumPaths'(1);
      metric_q    <= '0;
      mask_q      <= '0;
      mask_q[0]   <= start_task_i.rnti_valid;
    end else begin
      if (final_i) running_q <= 1'b0;
      if (apply_valid) begin
        active_q <= apply_active;
        if (apply_none) begin
          if (|active_q) et_index_q <= leaf_q;
        end else begin
          offset_q <= (offset_sum > (OffsetW + 1)'(MetricNone)) ? MetricNone : OffsetW'(offset_sum);
          for (int unsigned l = 0; l < NumPaths; l++) begin
            metric_q[l] <= apply_active[l] ? apply_metric[l] - apply_min : '0;
            mask_q[l]   <= apply_fork ? mask_q[apply_parent[l]] : apply_mask[l];
          end
        end
      end
    end
  end

  // CRC STATE AND DECIDED BITS
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      crc_q[0]     <= start_crc_init_i;
      payload_q[0] <= '0;
    end else if (apply_valid && apply_fork) begin
      for (int unsigned l = 0; l < NumPaths; l++) begin
        crc_q[l] <= crc_q[apply_parent[l]] ^ ((apply_bit[l] && !info_q.is_crc) ? info_q.row : '0);
        payload_q[l] <= payload_q[apply_parent[l]];
        payload_q[l][info_q.index] <= apply_bit[l];
      end
    end
  end

  // FINAL SELECTION
  logic                             select_valid;
  logic                             select_detected;
  logic [    MaxA-1:0]              select_payload;
  logic [         1:0]              select_rnti_index;
  logic [ OffsetW-1:0]              select_metric;
  logic [MaxPaths-1:0][OffsetW-1:0] select_path_metrics;
  logic [MaxPathW-1:0]              select_path;

  gsk_path_select #(
      .Cfg(Cfg)
  ) u_select (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .valid_i        (final_i && running_q && !flush),
      .active_i       (active_q),
      .metric_i       (metric_q),
      .offset_i       (offset_q),
      .mask_i         (mask_q),
      .payload_i      (payload_q),
      .valid_o        (select_valid),
      .detected_o     (select_detected),
      .payload_o      (select_payload),
      .rnti_index_o   (select_rnti_index),
      .metric_o       (select_metric),
      .path_metrics_o (select_path_metrics),
      .selected_path_o(select_path)
  );

  // The et_index register is stable from the final pulse, so the result reads it directly.
  always_comb begin
    result_o               = '0;
    result_o.status        = TaskDone;
    result_o.detected      = select_detected;
    result_o.payload       = select_detected ? select_payload : '0;
    result_o.rnti_index    = select_detected ? select_rnti_index : '0;
    result_o.metric        = select_metric;
    result_o.path_metrics  = select_path_metrics;
    result_o.selected_path = select_detected ? select_path : '0;
    result_o.et_index      = et_index_q;
  end
  assign result_valid_o = select_valid;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [CountW-1:0] active_count;
  logic [CountW-1:0] apply_count;
  always_comb begin
    active_count = '0;
    apply_count  = '0;
    for (int unsigned l = 0; l < NumPaths; l++) begin
      active_count += CountW'(active_q[l]);
      apply_count += CountW'(apply_active[l]);
    end
  end

  // Immediate forms, also read by the formal flow.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (active_count <= CountW'(NumPaths));
      if (running_q) assert ((PathW + 1)'(active_count) <= list_size_q);
      if (apply_valid && apply_fork)
        assert ((CountW + 1)'(apply_count) <= (CountW + 1)'(active_count) +
                (CountW + 1)'(apply_split_count));
      if (apply_valid && !apply_fork) assert ((apply_active & ~active_q) == '0);
    end
  end

`ifndef FORMAL
  pass_handshake_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_i && !pass_ready_o &&
      !cancel_i && !start_i && running_q |=> pass_valid_i);
  pass_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_accept |->
      pass_kind_i inside {PassFrozen, PassInfo, PassCrc});
  crc_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_accept && pass_kind_i == PassCrc
      |-> pass_info_i.is_crc && pass_info_i.index < AW'(DciCrcLen));
  payload_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_accept && pass_kind_i == PassInfo
      |-> !pass_info_i.is_crc && pass_info_i.index < AW'(MaxA));
  list_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !list_too_large);
  one_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_valid |-> in_flight_q);
  final_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_i |-> !in_flight_q);
  active_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_count <= CountW'(NumPaths));
  active_growth_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_valid && apply_fork |->
      (CountW + 1)'(apply_count) <=
      (CountW + 1)'(active_count) + (CountW + 1)'(apply_split_count));
  plain_no_growth_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_valid && !apply_fork |->
      (apply_active & ~active_q) == '0);
  bounded_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |->
      (PathW + 1)'(active_count) <= list_size_q);
  result_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |=> !result_valid_o);

  // Rule checks written from the formulas, not from the running value.
  longint limit_formula;
  longint pass_limit;
  logic   over_limit;
  logic   crc_mask_bad;
  logic   crc_flip_bad;

  always_comb begin
    limit_formula = longint'(limit_start) + longint'(limit_step) * (longint'(pass_leaf_i) + 1);
    pass_limit = longint'(limit_q);
    over_limit = 1'b0;
    crc_mask_bad = 1'b0;
    crc_flip_bad = 1'b0;
    for (int unsigned l = 0; l < NumPaths; l++) begin
      if (apply_active[l] && limit_on &&
          256 * (longint'(offset_q) + longint'(apply_metric[l])) > pass_limit)
        over_limit = 1'b1;
      if (apply_active[l] && ((apply_mask[l] & ~mask_q[l]) != '0 || apply_mask[l] == '0))
        crc_mask_bad = 1'b1;
      if (apply_active[l] && apply_bit[l] != pass_hd_i[l] && pass_flip_i[l] >= PenaltyW'(gate))
        crc_flip_bad = 1'b1;
    end
  end

  no_pass_in_setup_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_accept |-> setup_done);
  limit_formula_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_accept && limit_on |->
      longint'(pick_limit) == limit_formula);
  survivor_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_valid |-> !over_limit);
  crc_mask_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_valid && !apply_fork &&
      kind_q == PassCrc && info_q.index >= AW'(DciCrcLen - RntiW) |-> !crc_mask_bad);
  crc_gate_closed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plain_start_q && kind_q == PassCrc &&
      gate == '0 |-> crc_flip == '0);
  single_path_rule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q && setup_done &&
      list_size_q == (PathW + 1)'(1) |-> gate == '0 && !limit_on);
  crc_flip_cost_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_valid && !apply_fork &&
      kind_q == PassCrc |-> !crc_flip_bad);
  payload_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_accept && pass_kind_i == PassInfo
      |-> !tail);
  crc_tail_gate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plain_start_q && kind_q == PassCrc &&
      tail |-> gate == '0);
  crc_tail_hard_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_valid && !apply_fork &&
      kind_q == PassCrc && tail |-> ((apply_bit ^ pass_hd_i) & apply_active) == '0);
  limit_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_accept && step_fits |->
      pick_limit >= limit_q);
`endif
`endif

endmodule
