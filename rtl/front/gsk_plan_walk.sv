// Picks the K information positions by walking the reliability sequence from its reliable end.
module gsk_plan_walk #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge
) (
    input  logic                                                clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                start_i,
    input  logic                  [        gsk_pkg::NLog2W-1:0] n_log2_i,
    input  logic                  [            gsk_pkg::KW-1:0] k_i,
    input  logic                  [         gsk_pkg::DecEW-1:0] e_i,
    input  gsk_pkg::gsk_rm_mode_e                               mode_i,
    output logic                                                done_o,
    output logic                  [gsk_pkg::cfg_n_max(Cfg)-1:0] info_o
);

  import gsk_pkg::*;
  import gsk_tables_pkg::*;

  localparam int unsigned NMax = cfg_n_max(Cfg);
  localparam int unsigned Lanes = 16;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Groups = NumReliability / Lanes;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned BlockLog2Min = 5;  // 32 sub-blocks
  localparam int unsigned PosW = gsk_front_pkg::PosW;
  localparam int unsigned CountW = ReliabilityW + 1;
  localparam gsk_reliability_t Rank = reliability_rank();

  // RATE-MATCHING LIMITS
  // Puncturing freezes u_j below ceil(3N/4 - E/2) when E >= 3N/4, else below ceil(9N/16 - E/4).
  logic [PosW-1:0] n_value;
  logic [PosW+3:0] three_n_quarter;
  logic [PosW+3:0] nine_n_sixteenth;
  logic [PosW-1:0] bound_q;
  logic [PosW-1:0] punctured_q;
  logic [PosW-1:0] kept_q;

  assign n_value = PosW'(1) << n_log2_i;
  assign three_n_quarter = (PosW + 4)'(3) * (PosW + 4)'(n_value) - ((PosW + 4)'(e_i) << 1) + 3;
  assign nine_n_sixteenth = (PosW + 4)'(9) * (PosW + 4)'(n_value) - ((PosW + 4)'(e_i) << 2) + 15;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      if ((PosW + 2)'(e_i) << 2 >= (PosW + 2)'(3) * (PosW + 2)'(n_value)) begin
        bound_q <= PosW'(three_n_quarter >> 2);
      end else begin
        bound_q <= PosW'(nine_n_sixteenth >> 4);
      end
      punctured_q <= n_value - PosW'(e_i);
      kept_q <= PosW'(e_i);
    end
  end

  // WALK
  logic issue_q;
  logic [GroupW-1:0] group_q;
  logic stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      group_q <= '0;
    end else if (start_i) begin
      issue_q <= 1'b1;
      group_q <= GroupW'(Groups - 1);
    end else if (issue_q) begin
      group_q <= group_q - 1'b1;
      if (group_q == '0 || stop) issue_q <= 1'b0;
    end
  end

  // Table read
  logic read_valid_q;
  logic [GroupW-1:0] read_group_q;
  logic [Lanes-1:0][ReliabilityW-1:0] read_position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_valid_q <= 1'b0;
    else read_valid_q <= issue_q && !start_i && !stop;
  end

  // Each lane reads its own 64-entry slice of the sequence
  typedef logic [ReliabilityW-1:0] lane_table_t[Groups];

  function automatic lane_table_t lane_table(int unsigned lane);
    lane_table_t slice;
    for (int unsigned group = 0; group < Groups; group++) begin
      slice[group] = Reliability[group*Lanes+lane];
    end
    return slice;
  endfunction

  always_ff @(posedge clk_i) begin
    read_group_q <= group_q;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam lane_table_t LaneTable = lane_table(lane);
    always_ff @(posedge clk_i) begin
      read_position_q[lane] <= LaneTable[group_q];
    end
  end

  // Usable positions
  logic usable_valid_q;
  logic [GroupW-1:0] usable_group_q;
  logic [Lanes-1:0] usable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) usable_valid_q <= 1'b0;
    else usable_valid_q <= read_valid_q && !stop;
  end

  always_ff @(posedge clk_i) begin
    usable_group_q <= read_group_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      usable_q[lane] <= (PosW'(read_position_q[lane]) < n_value) && !gsk_front_pkg::prefrozen(
          read_position_q[lane], n_log2_i, mode_i, bound_q, punctured_q, kept_q);
    end
  end

  // Selection, most reliable lane first
  logic [CountW-1:0] picked_q;
  logic [Lanes-1:0] take;
  logic [Groups-1:0] group_hot;
  logic done_q;  // also high from reset until the first start

  // Lanes above this one, counted on the reversed lane order and registered
  logic [Lanes-1:0] usable_reversed;
  logic [Lanes-1:0][LaneW:0] above_reversed;
  logic [LaneW:0] usable_count;
  logic count_valid_q;
  logic [GroupW-1:0] count_group_q;
  logic [Lanes-1:0] count_usable_q;
  logic [Lanes-1:0][LaneW:0] count_above_q;
  logic [LaneW:0] count_total_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      usable_reversed[lane] = usable_q[Lanes-1-lane];
    end
  end

  gsk_prefix_count #(
      .Width (Lanes),
      .CountW(LaneW + 1)
  ) u_above (
      .bits_i (usable_reversed),
      .below_o(above_reversed),
      .total_o(usable_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_valid_q <= 1'b0;
    else count_valid_q <= usable_valid_q && !stop;
  end

  always_ff @(posedge clk_i) begin
    count_group_q  <= usable_group_q;
    count_usable_q <= usable_q;
    count_total_q  <= usable_count;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      count_above_q[lane] <= above_reversed[Lanes-1-lane];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      take[lane] = count_valid_q && count_usable_q[lane] &&
          (picked_q + CountW'(count_above_q[lane]) < CountW'(k_i));
    end
    group_hot = '0;
    group_hot[count_group_q] = count_valid_q;
  end

  assign stop = done_q || picked_q >= CountW'(k_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= '0;
      done_q   <= 1'b1;
    end else if (start_i) begin
      picked_q <= '0;
      done_q   <= 1'b0;
    end else begin
      if (count_valid_q) picked_q <= picked_q + CountW'(count_total_q);
      if (!done_q && picked_q >= CountW'(k_i)) done_q <= 1'b1;
      if (!done_q && !issue_q && !read_valid_q && !usable_valid_q && !count_valid_q) begin
        done_q <= 1'b1;
      end
    end
  end

  // Every position is set by exactly one (group, lane) of the sequence
  for (genvar position = 0; position < NMax; position++) begin : g_info
    localparam int unsigned Order = int'(Rank[position]);
    always_ff @(posedge clk_i) begin
      if (start_i) info_o[position] <= 1'b0;
      else if (group_hot[Order/Lanes] && take[Order%Lanes]) info_o[position] <= 1'b1;
    end
  end

  assign done_o = done_q;

`ifndef SYNTHESIS
  n_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> n_log2_i >= NLog2W'(BlockLog2Min) && n_log2_i <= NLog2W'(Cfg.NMaxLog2));
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> done_q);
  inputs_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i || !done_q |=> $stable(
      k_i
  ) && $stable(
      n_log2_i
  ) && $stable(
      e_i
  ) && $stable(
      mode_i
  ));
  enough_positions :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      done_q
  ) |-> picked_q >= CountW'(k_i));
  picked_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      done_q
  ) |-> $countones(
      info_o
  ) == int'(k_i));
`endif

endmodule
