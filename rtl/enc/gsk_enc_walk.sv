// Information and parity-check positions of an encode job, from the reliable end of the sequence.
module gsk_enc_walk #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter int unsigned ShiftW = 32,
    localparam int unsigned NMax = gsk_pkg::cfg_n_max(Cfg),
    localparam int unsigned CountW = gsk_pkg::EncAW + 2
) (
    input logic clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic start_i,
    input logic [gsk_pkg::NLog2W-1:0] n_log2_i,
    input logic [CountW-1:0] k_i,  // K
    input logic [1:0] n_pc_i,
    input logic n_pc_wm_i,
    input logic [gsk_pkg::EncEW-1:0] e_i,
    input gsk_pkg::gsk_rm_mode_e mode_i,
    output logic done_o,
    input logic shift_i,  // drop the lowest ShiftW positions
    output logic [NMax-1:0] info_o,  // data and parity-check
    output logic [NMax-1:0] pc_o
);

  import gsk_pkg::*;
  import gsk_tables_pkg::*;

  localparam int unsigned Lanes = 16;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned Groups = NumReliability / Lanes;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned BlockLog2Min = 5;
  localparam int unsigned PosW = gsk_front_pkg::PosW;
  localparam int unsigned WeightW = $clog2(ReliabilityW + 1);
  localparam gsk_reliability_t Rank = reliability_rank();

  // JOB LIMITS
  // Pre-freezing applies only when E < N, so E fits the position width there.
  logic [  PosW-1:0] n_value;
  logic [  PosW-1:0] e_low;
  logic [  PosW+3:0] three_n_quarter;
  logic [  PosW+3:0] nine_n_sixteenth;
  logic [  PosW-1:0] bound_q;
  logic [  PosW-1:0] punctured_q;
  logic [  PosW-1:0] kept_q;
  logic [CountW-1:0] total_q;  // K + n_PC
  logic [CountW-1:0] plain_from_q;  // first pick index of the plain parity-check bits

  assign n_value = PosW'(1) << n_log2_i;
  assign e_low = PosW'(e_i);
  assign three_n_quarter = (PosW + 4)'(3) * (PosW + 4)'(n_value) - ((PosW + 4)'(e_low) << 1) + 3;
  assign nine_n_sixteenth = (PosW + 4)'(9) * (PosW + 4)'(n_value) - ((PosW + 4)'(e_low) << 2) + 15;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      if ((PosW + 2)'(e_low) << 2 >= (PosW + 2)'(3) * (PosW + 2)'(n_value)) begin
        bound_q <= PosW'(three_n_quarter >> 2);
      end else begin
        bound_q <= PosW'(nine_n_sixteenth >> 4);
      end
      punctured_q  <= n_value - e_low;
      kept_q       <= e_low;
      total_q      <= k_i + CountW'(n_pc_i);
      plain_from_q <= k_i + CountW'(n_pc_wm_i);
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

  // Table read, each lane from its own slice of the sequence
  typedef logic [ReliabilityW-1:0] lane_table_t[Groups];

  function automatic lane_table_t lane_table(int unsigned lane);
    lane_table_t slice;
    for (int unsigned group = 0; group < Groups; group++) begin
      slice[group] = Reliability[group*Lanes+lane];
    end
    return slice;
  endfunction

  logic read_valid_q;
  logic [GroupW-1:0] read_group_q;
  logic [Lanes-1:0][ReliabilityW-1:0] read_position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_valid_q <= 1'b0;
    else read_valid_q <= issue_q && !start_i && !stop;
  end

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
  logic [Lanes-1:0][ReliabilityW-1:0] usable_position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) usable_valid_q <= 1'b0;
    else usable_valid_q <= read_valid_q && !stop;
  end

  always_ff @(posedge clk_i) begin
    usable_group_q    <= read_group_q;
    usable_position_q <= read_position_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      usable_q[lane] <= (PosW'(read_position_q[lane]) < n_value) && !gsk_front_pkg::prefrozen(
          read_position_q[lane], n_log2_i, mode_i, bound_q, punctured_q, kept_q);
    end
  end

  // Lanes above each lane in reliability, registered
  logic [Lanes-1:0] usable_reversed;
  logic [Lanes-1:0][LaneW:0] above_reversed;
  logic [LaneW:0] usable_count;
  logic count_valid_q;
  logic [GroupW-1:0] count_group_q;
  logic [Lanes-1:0] count_usable_q;
  logic [Lanes-1:0][LaneW:0] count_above_q;
  logic [LaneW:0] count_total_q;
  logic [Lanes-1:0][ReliabilityW-1:0] count_position_q;
  logic [Lanes-1:0][WeightW-1:0] count_weight_q;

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
    count_group_q    <= usable_group_q;
    count_usable_q   <= usable_q;
    count_total_q    <= usable_count;
    count_position_q <= usable_position_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      count_above_q[lane]  <= above_reversed[Lanes-1-lane];
      count_weight_q[lane] <= WeightW'($countones(usable_position_q[lane]));
    end
  end

  // SELECTION
  logic [CountW-1:0] picked_q;
  logic [Lanes-1:0][CountW-1:0] pick_index;
  logic [Lanes-1:0] take;
  logic [Lanes-1:0] take_plain;
  logic [Groups-1:0] group_hot;
  logic done_q;  // also high from reset until the first start

  always_comb begin
    group_hot = '0;
    group_hot[count_group_q] = count_valid_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      pick_index[lane] = picked_q + CountW'(count_above_q[lane]);
      take[lane] = count_valid_q && count_usable_q[lane] && (pick_index[lane] < total_q);
      take_plain[lane] = take[lane] && (pick_index[lane] >= plain_from_q);
    end
  end

  assign stop = done_q || picked_q >= total_q;

  // Minimum row weight among the K most reliable picks, the most reliable one on a tie
  typedef struct packed {
    logic                    found;
    logic [WeightW-1:0]      weight;
    logic [ReliabilityW-1:0] position;
  } weight_pick_t;

  // A higher lane is more reliable, so it wins a tie against a lower one.
  function automatic weight_pick_t lighter(weight_pick_t low, weight_pick_t high);
    if (high.found && (!low.found || high.weight <= low.weight)) return high;
    return low;
  endfunction

  localparam int unsigned WeightLevels = $clog2(Lanes);

  weight_pick_t [WeightLevels:0][Lanes-1:0] weight_tree;
  logic wm_lane_found;
  logic [WeightW-1:0] wm_lane_weight;
  logic [ReliabilityW-1:0] wm_lane_position;

  always_comb begin
    weight_tree = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      weight_tree[0][lane].found    = take[lane] && (pick_index[lane] < k_i);
      weight_tree[0][lane].weight   = count_weight_q[lane];
      weight_tree[0][lane].position = count_position_q[lane];
    end
    for (int unsigned level = 1; level <= WeightLevels; level++) begin
      for (int unsigned node = 0; node < (Lanes >> level); node++) begin
        weight_tree[level][node] =
            lighter(weight_tree[level-1][2*node], weight_tree[level-1][2*node+1]);
      end
    end
  end

  assign wm_lane_found    = weight_tree[WeightLevels][0].found;
  assign wm_lane_weight   = weight_tree[WeightLevels][0].weight;
  assign wm_lane_position = weight_tree[WeightLevels][0].position;

  logic wm_found_q;
  logic [WeightW-1:0] wm_weight_q;
  logic [ReliabilityW-1:0] wm_position_q;
  logic lane_found_q;
  logic [WeightW-1:0] lane_weight_q;
  logic [ReliabilityW-1:0] lane_position_q;
  logic marked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q        <= '0;
      done_q          <= 1'b1;
      lane_found_q    <= 1'b0;
      lane_weight_q   <= '0;
      lane_position_q <= '0;
      wm_found_q      <= 1'b0;
      wm_weight_q     <= '0;
      wm_position_q   <= '0;
      marked_q        <= 1'b1;
    end else if (start_i) begin
      picked_q     <= '0;
      done_q       <= 1'b0;
      lane_found_q <= 1'b0;
      wm_found_q   <= 1'b0;
      marked_q     <= 1'b0;
    end else begin
      if (count_valid_q) picked_q <= picked_q + CountW'(count_total_q);
      lane_found_q    <= wm_lane_found;
      lane_weight_q   <= wm_lane_weight;
      lane_position_q <= wm_lane_position;
      if (lane_found_q && (!wm_found_q || lane_weight_q < wm_weight_q)) begin
        wm_found_q    <= 1'b1;
        wm_weight_q   <= lane_weight_q;
        wm_position_q <= lane_position_q;
      end
      if (!done_q && !issue_q && !read_valid_q && !usable_valid_q && !count_valid_q
          && !lane_found_q) begin
        if (!marked_q) marked_q <= 1'b1;
        else done_q <= 1'b1;
      end
    end
  end

  // Every position is set by exactly one (group, lane) of the sequence
  logic mark_wm;

  assign mark_wm = !done_q && !marked_q && !issue_q && !read_valid_q && !usable_valid_q
      && !count_valid_q && !lane_found_q && n_pc_wm_i && wm_found_q;

  for (genvar position = 0; position < NMax; position++) begin : g_mask
    localparam int unsigned Order = int'(Rank[position]);
    logic info_above;
    logic pc_above;

    if (position + ShiftW < NMax) begin : g_above
      assign info_above = info_o[position+ShiftW];
      assign pc_above   = pc_o[position+ShiftW];
    end else begin : g_top
      assign info_above = 1'b0;
      assign pc_above   = 1'b0;
    end

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        info_o[position] <= 1'b0;
        pc_o[position]   <= 1'b0;
      end else if (shift_i) begin
        info_o[position] <= info_above;
        pc_o[position]   <= pc_above;
      end else if (group_hot[Order/Lanes]) begin
        if (take[Order%Lanes]) info_o[position] <= 1'b1;
        if (take_plain[Order%Lanes]) pc_o[position] <= 1'b1;
      end else if (mark_wm && wm_position_q == ReliabilityW'(position)) begin
        pc_o[position] <= 1'b1;
      end
    end
  end

  assign done_o = done_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> done_q);

  inputs_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_q |-> $stable(
      k_i
  ) && $stable(
      n_log2_i
  ) && $stable(
      e_i
  ) && $stable(
      mode_i
  ) && $stable(
      n_pc_i
  ) && $stable(
      n_pc_wm_i
  ));

  n_in_build_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> n_log2_i >= NLog2W'(BlockLog2Min) && n_log2_i <= NLog2W'(Cfg.NMaxLog2));

  shift_when_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_i |-> done_q && !start_i);

  enough_positions_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(done_q) |-> picked_q >= total_q);
`endif

endmodule
