// Number of set bits below each position, as a log-depth prefix sum.
module gsk_prefix_count #(
    parameter int unsigned Width  = 32,
    parameter int unsigned CountW = $clog2(Width) + 1
) (
    input  logic [ Width-1:0]             bits_i,
    output logic [ Width-1:0][CountW-1:0] below_o,
    output logic [CountW-1:0]             total_o
);

  localparam int unsigned Levels = $clog2(Width);

  // Kogge-Stone over the inclusive counts
  // Each level is only as wide as its largest sum, so no adder carries into bits that stay zero.
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned SumW = (level + 1 < CountW) ? level + 1 : CountW;
    logic [Width-1:0][SumW-1:0] partial;
    for (genvar i = 0; i < Width; i++) begin : g_bit
      if (level == 0) begin : g_leaf
        assign partial[i] = SumW'(bits_i[i]);
      end else if (2 * i >= (1 << level)) begin : g_add
        assign partial[i] = SumW'(g_level[level-1].partial[i])
            + SumW'(g_level[level-1].partial[i-(1<<(level-1))]);
      end else begin : g_pass
        assign partial[i] = SumW'(g_level[level-1].partial[i]);
      end
    end
  end

  // Exclusive counts
  // Each position takes its neighbour's inclusive count, which avoids a subtractor.
  assign below_o[0] = '0;
  for (genvar i = 1; i < Width; i++) begin : g_below
    assign below_o[i] = CountW'(g_level[Levels].partial[i-1]);
  end

  assign total_o = CountW'(g_level[Levels].partial[Width-1]);

endmodule
