// Path index assignment after a fork pass, from the surviving forks of each parent.
module gsk_path_assign #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned CountW = $clog2(NumPaths + 1),
    localparam int unsigned MetricW = gsk_pkg::MetricW
) (
    input  logic [NumPaths-1:0][        1:0]              survive_i,     // [parent][bit]
    input  logic [NumPaths-1:0][        1:0][MetricW-1:0] metric_i,
    output logic [NumPaths-1:0][  PathW-1:0]              parent_o,
    output logic [NumPaths-1:0]                           bit_o,
    output logic [NumPaths-1:0]                           active_o,
    output logic [NumPaths-1:0][MetricW-1:0]              metric_o,
    output logic [  CountW-1:0]                           split_count_o
);

  // RETIRE AND SPLIT
  logic [NumPaths-1:0] free;
  logic [NumPaths-1:0] split;

  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      free[l]  = !survive_i[l][0] && !survive_i[l][1];
      split[l] = survive_i[l][0] && survive_i[l][1];
    end
  end

  // PREFIX COUNTS
  logic [NumPaths-1:0][CountW-1:0] split_rank;
  logic [NumPaths-1:0][CountW-1:0] free_rank;

  always_comb begin
    split_count_o = '0;
    for (int unsigned l = 0; l < NumPaths; l++) begin
      split_rank[l] = '0;
      free_rank[l]  = '0;
      for (int unsigned k = 0; k < l; k++) begin
        split_rank[l] += CountW'(split[k]);
        free_rank[l] += CountW'(free[k]);
      end
      split_count_o += CountW'(split[l]);
    end
  end

  // MATCH FREE INDICES TO SPLITTING PARENTS
  // The n-th splitting parent takes the n-th free index, so parents are served in index order.
  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      parent_o[l] = PathW'(l);
      bit_o[l]    = survive_i[l][1] && !survive_i[l][0];
      active_o[l] = !free[l];
      metric_o[l] = bit_o[l] ? metric_i[l][1] : metric_i[l][0];
      if (free[l]) begin
        parent_o[l] = '0;
        bit_o[l]    = 1'b1;
        metric_o[l] = '0;
        for (int unsigned p = 0; p < NumPaths; p++) begin
          if (split[p] && split_rank[p] == free_rank[l]) begin
            parent_o[l] |= PathW'(p);
            active_o[l] = 1'b1;
            metric_o[l] |= metric_i[p][1];
          end
        end
        if (!active_o[l]) begin
          parent_o[l] = PathW'(l);
          bit_o[l]    = 1'b0;
        end
      end
    end
  end

endmodule
