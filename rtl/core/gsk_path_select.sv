// Final selection of the winning path at the end of a task.
module gsk_path_select #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned MetricW = gsk_pkg::MetricW,
    localparam int unsigned OffsetW = gsk_pkg::OffsetW,
    localparam int unsigned NumRnti = gsk_pkg::NumRnti,
    localparam int unsigned MaxA = gsk_pkg::MaxA,
    localparam int unsigned MaxPaths = gsk_pkg::MaxPaths,
    localparam int unsigned MaxPathW = gsk_pkg::MaxPathW
) (
    input  logic                             clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             flush_i,
    input  logic                             valid_i,
    input  logic [NumPaths-1:0]              active_i,
    input  logic [NumPaths-1:0][MetricW-1:0] metric_i,
    input  logic [ OffsetW-1:0]              offset_i,
    input  logic [NumPaths-1:0][NumRnti-1:0] mask_i,
    input  logic [NumPaths-1:0][   MaxA-1:0] payload_i,
    output logic                             valid_o,
    output logic                             detected_o,
    output logic [    MaxA-1:0]              payload_o,
    output logic [         1:0]              rnti_index_o,
    output logic [ OffsetW-1:0]              metric_o,
    output logic [MaxPaths-1:0][OffsetW-1:0] path_metrics_o,
    output logic [MaxPathW-1:0]              selected_path_o
);

  // STAGE 1: PAIRWISE ORDER AND ABSOLUTE METRICS
  logic [NumPaths-1:0][NumPaths-1:0] ahead_d;  // [i][j]: path i wins over path j
  logic [NumPaths-1:0][NumPaths-1:0] ahead_q;
  logic [MaxPaths-1:0][ OffsetW-1:0] absolute_d;
  logic [MaxPaths-1:0][ OffsetW-1:0] absolute_q;
  logic [NumPaths-1:0]               active_q;
  logic                              order_valid_q;

  always_comb begin
    for (int unsigned i = 0; i < NumPaths; i++) begin
      for (int unsigned j = 0; j < NumPaths; j++) begin
        if (i == j) ahead_d[i][j] = 1'b1;
        else if (!active_i[j]) ahead_d[i][j] = 1'b1;
        else if (i < j) ahead_d[i][j] = metric_i[i] <= metric_i[j];
        else ahead_d[i][j] = metric_i[i] < metric_i[j];
      end
    end
    absolute_d = '1;
    for (int unsigned l = 0; l < NumPaths; l++) begin
      if (active_i[l]) begin
        absolute_d[l] = gsk_pkg::MetricNone;
        if ((OffsetW + 1)'(offset_i) + (OffsetW + 1)'(metric_i[l]) < (OffsetW + 1)'(gsk_pkg::MetricNone))
          absolute_d[l] = offset_i + OffsetW'(metric_i[l]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
    end else begin
      order_valid_q <= valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      ahead_q    <= ahead_d;
      absolute_q <= absolute_d;
      active_q   <= active_i;
    end
  end

  // STAGE 2: WINNER
  logic [NumPaths-1:0] winner;
  logic [    MaxA-1:0] payload_d;
  logic [ NumRnti-1:0] mask_d;
  logic [ OffsetW-1:0] metric_d;
  logic [MaxPathW-1:0] selected_d;
  logic [         1:0] rnti_index_d;

  always_comb begin
    payload_d  = '0;
    mask_d     = '0;
    metric_d   = '0;
    selected_d = '0;
    for (int unsigned i = 0; i < NumPaths; i++) begin
      winner[i] = active_q[i] && (&ahead_q[i]);
      if (winner[i]) begin
        payload_d |= payload_i[i];
        mask_d |= mask_i[i];
        metric_d |= absolute_q[i];
        selected_d |= MaxPathW'(i);
      end
    end
    rnti_index_d = '0;
    for (int r = NumRnti - 1; r >= 0; r--) begin
      if (mask_d[r]) rnti_index_d = 2'(r);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= order_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_valid_q) begin
      detected_o      <= |active_q;
      payload_o       <= payload_d;
      rnti_index_o    <= rnti_index_d;
      metric_o        <= metric_d;
      path_metrics_o  <= absolute_q;
      selected_path_o <= selected_d;
    end
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  // ASSERTIONS
  one_winner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_valid_q |-> $countones(
      winner
  ) == ((|active_q) ? 1 : 0));
`endif
`endif

endmodule
