// Two-stage rank selector that keeps the list-size best forks of a pass.
module gsk_sorter #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned NumKeys = 2 * NumPaths,
    localparam int unsigned RankW = $clog2(NumKeys) + 1,
    localparam int unsigned MetricW = gsk_pkg::MetricW
) (
    input  logic                            clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            flush_i,
    input  logic                            valid_i,
    input  logic [NumKeys-1:0][MetricW-1:0] metric_i,      // key k is fork (k / 2, bit k % 2)
    input  logic [NumKeys-1:0]              eligible_i,
    input  logic [    PathW:0]              list_size_i,
    output logic                            valid_o,
    output logic [NumKeys-1:0]              survive_o,
    output logic [MetricW-1:0]              min_metric_o,
    output logic [NumKeys-1:0][MetricW-1:0] metric_o
);

  // PAIRWISE ORDER
  // Keys are distinct because the fork index breaks every tie, so only i < j is stored.
  logic [NumKeys-1:0][NumKeys-1:0] before_d;  // [i][j]: key i sorts ahead of key j
  logic [NumKeys-1:0][NumKeys-1:0] before_q;
  logic [NumKeys-1:0]              eligible_q;
  logic [NumKeys-1:0][MetricW-1:0] metric_q;
  logic                            compare_valid_q;

  always_comb begin
    before_d = '0;
    for (int unsigned i = 0; i < NumKeys; i++) begin
      for (int unsigned j = i + 1; j < NumKeys; j++) begin
        if (eligible_i[i] != eligible_i[j]) begin
          before_d[i][j] = eligible_i[i];
        end else begin
          before_d[i][j] = metric_i[i] <= metric_i[j];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      before_q   <= before_d;
      eligible_q <= eligible_i;
      metric_q   <= metric_i;
    end
  end

  // RANK AND CUT
  logic [NumKeys-1:0][RankW-1:0] rank;
  logic [NumKeys-1:0]            survive_d;
  logic [MetricW-1:0]            min_metric_d;

  always_comb begin
    min_metric_d = '0;
    for (int unsigned i = 0; i < NumKeys; i++) begin
      rank[i] = '0;
      for (int unsigned j = 0; j < NumKeys; j++) begin
        if (j < i) rank[i] += RankW'(before_q[j][i]);
        else if (j > i) rank[i] += RankW'(!before_q[i][j]);
      end
      survive_d[i] = eligible_q[i] && (rank[i] < RankW'(list_size_i));
      if (eligible_q[i] && rank[i] == '0) min_metric_d |= metric_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= compare_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_valid_q) begin
      survive_o    <= survive_d;
      min_metric_o <= min_metric_d;
      metric_o     <= metric_q;
    end
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  // ASSERTIONS
  logic [RankW-1:0] survivors;
  logic [RankW-1:0] eligibles;
  always_comb begin
    survivors = '0;
    eligibles = '0;
    for (int unsigned i = 0; i < NumKeys; i++) begin
      survivors += RankW'(survive_d[i]);
      eligibles += RankW'(eligible_q[i]);
    end
  end

  keep_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) compare_valid_q |->
      survivors == ((eligibles < RankW'(list_size_i)) ? eligibles : RankW'(list_size_i)));
  list_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |->
      list_size_i != '0 && list_size_i <= (PathW + 1)'(NumPaths));
`endif
`endif

endmodule
