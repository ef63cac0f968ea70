// Information entries of a DCI plan, the CRC flag of every rank and the CRC start state.
module gsk_plan_info #(
    parameter type info_t = gsk_pkg::gsk_info_t
) (
    input  logic                           clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           start_i,
    input  logic  [       gsk_pkg::KW-1:0] k_i,
    input  logic  [       gsk_pkg::AW-1:0] a_i,
    output logic                           entry_valid_o,
    output logic  [       gsk_pkg::KW-1:0] entry_index_o,
    output info_t                          entry_o,
    output logic                           rank_valid_o,
    output logic  [     gsk_pkg::MaxK-1:0] rank_crc_o,
    output logic                           crc_init_valid_o,
    output logic  [gsk_pkg::DciCrcLen-1:0] crc_init_o
);

  import gsk_pkg::*;
  import gsk_tables_pkg::*;

  localparam int unsigned Lanes = 16;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned TableGroups = (NumInterleaver + Lanes - 1) / Lanes;
  localparam int unsigned TableW = TableGroups * Lanes;
  localparam int unsigned TableIdxW = $clog2(TableW);
  localparam int unsigned TableGroupW = $clog2(TableGroups);
  localparam int unsigned CrcBitsFirst = NumInterleaver - DciCrcLen;  // entries 140..163 are CRC bits
  localparam int unsigned ExpW = AW;
  localparam int unsigned ExpStages = ExpW / 2;
  localparam int unsigned RankPadW = MaxK + Lanes;

  // CRC24C ARITHMETIC
  // Registers hold p_0 in the most significant bit, as the shift register of TS 38.212 section 5.1.
  localparam logic [DciCrcLen-1:0] Crc24cPoly = 24'hB2B117;

  function automatic logic [DciCrcLen-1:0] crc_shift(logic [DciCrcLen-1:0] state);
    return {state[DciCrcLen-2:0], 1'b0} ^ (state[DciCrcLen-1] ? Crc24cPoly : '0);
  endfunction

  typedef logic [DciCrcLen-1:0][DciCrcLen-1:0] crc_matrix_t;

  // Row i of matrix b holds the input bits that feed output bit i after 2^b shifts.
  function automatic crc_matrix_t crc_power(int unsigned power_log2);
    crc_matrix_t matrix;
    logic [DciCrcLen-1:0] column;
    matrix = '0;
    for (int unsigned j = 0; j < DciCrcLen; j++) begin
      column = DciCrcLen'(1) << j;
      for (int unsigned step = 0; step < (1 << power_log2); step++) column = crc_shift(column);
      for (int unsigned i = 0; i < DciCrcLen; i++) matrix[i][j] = column[i];
    end
    return matrix;
  endfunction

  function automatic logic [DciCrcLen-1:0] crc_apply(crc_matrix_t matrix,
                                                     logic [DciCrcLen-1:0] state);
    logic [DciCrcLen-1:0] result;
    for (int unsigned i = 0; i < DciCrcLen; i++) result[i] = ^(matrix[i] & state);
    return result;
  endfunction

  // State after the 24 leading ones
  function automatic logic [DciCrcLen-1:0] crc_of_ones();
    logic [DciCrcLen-1:0] state;
    state = '0;
    for (int unsigned i = 0; i < DciCrcLen; i++) begin
      state = {state[DciCrcLen-2:0], 1'b0} ^ ((state[DciCrcLen-1] ^ 1'b1) ? Crc24cPoly : '0);
    end
    return state;
  endfunction

  localparam logic [DciCrcLen-1:0] CrcOnes = crc_of_ones();

  // SELECTED TABLE ENTRIES
  // Entry t of the interleaver table is kept for K when its value is at least 164 - K.
  logic [KW-1:0] keep_from;
  logic [TableW-1:0] keep;

  assign keep_from = KW'(NumInterleaver) - k_i;

  always_comb begin
    keep = '0;
    for (int unsigned t = 0; t < NumInterleaver; t++) begin
      keep[t] = InputInterleaver[t] >= keep_from;
    end
  end

  // ENTRY STREAM
  logic scan_valid;
  logic [TableIdxW-1:0] scan_index;
  logic scan_last;
  logic scan_busy;

  gsk_plan_scan #(
      .Width (TableW),
      .GroupW(Lanes),
      .IndexW(TableIdxW)
  ) u_scan (
      .clk_i,
      .rst_ni,
      .load_i (start_i),
      .mask_i (keep),
      .valid_o(scan_valid),
      .ready_i(1'b1),
      .index_o(scan_index),
      .last_o (scan_last),
      .busy_o (scan_busy)
  );

  logic pick_valid_q;
  logic [TableIdxW-1:0] pick_index_q;
  logic [KW-1:0] pick_rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_rank_q  <= '0;
    end else begin
      pick_valid_q <= scan_valid;
      if (start_i) pick_rank_q <= '0;
      else if (pick_valid_q) pick_rank_q <= pick_rank_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_index_q <= scan_index;
  end

  // Source bit of each entry
  logic [InterleaverW-1:0] source;
  logic source_crc;
  logic [AW-1:0] source_index;

  assign source = InputInterleaver[pick_index_q];
  assign source_crc = source >= InterleaverW'(CrcBitsFirst);
  assign source_index = source_crc ? AW'(source - InterleaverW'(CrcBitsFirst)) :
                                     AW'(source - keep_from);

  // Check row of a_i is the state after a_i = 1 and A - 1 - i further zeros
  typedef crc_matrix_t [ExpW-1:0] crc_powers_t;

  function automatic crc_powers_t crc_powers();
    crc_powers_t powers;
    for (int unsigned b = 0; b < ExpW; b++) powers[b] = crc_power(b);
    return powers;
  endfunction

  localparam crc_powers_t CrcPowers = crc_powers();

  logic [ExpStages:0] row_valid_q;
  logic [ExpStages:0][KW-1:0] row_rank_q;
  logic [ExpStages:0] row_crc_q;
  logic [ExpStages:0][AW-1:0] row_index_q;
  logic [ExpStages:0][ExpW-1:0] row_exp_q;
  logic [ExpStages:0][DciCrcLen-1:0] row_q;
  logic [ExpStages-1:0][DciCrcLen-1:0] row_next;

  always_comb begin
    for (int unsigned stage = 0; stage < ExpStages; stage++) begin
      row_next[stage] = row_q[stage];
      if (row_exp_q[stage][2*stage]) begin
        row_next[stage] = crc_apply(CrcPowers[2*stage], row_next[stage]);
      end
      if (row_exp_q[stage][2*stage+1]) begin
        row_next[stage] = crc_apply(CrcPowers[2*stage+1], row_next[stage]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) row_valid_q <= '0;
    else row_valid_q <= {row_valid_q[ExpStages-1:0], pick_valid_q};
  end

  always_ff @(posedge clk_i) begin
    row_rank_q[0] <= pick_rank_q;
    row_crc_q[0] <= source_crc;
    row_index_q[0] <= source_index;
    row_exp_q[0] <= a_i - source_index - 1'b1;
    row_q[0] <= Crc24cPoly;
    for (int unsigned stage = 0; stage < ExpStages; stage++) begin
      row_q[stage+1] <= row_next[stage];
      row_rank_q[stage+1] <= row_rank_q[stage];
      row_crc_q[stage+1] <= row_crc_q[stage];
      row_index_q[stage+1] <= row_index_q[stage];
      row_exp_q[stage+1] <= row_exp_q[stage];
    end
  end

  assign entry_valid_o = row_valid_q[ExpStages];
  assign entry_index_o = row_rank_q[ExpStages];

  always_comb begin
    entry_o = '0;
    entry_o.is_crc = row_crc_q[ExpStages];
    entry_o.index = row_index_q[ExpStages];
    entry_o.row = row_crc_q[ExpStages] ? '0 : row_q[ExpStages];
  end

  // CRC FLAG OF EVERY RANK
  // Sixteen table entries a cycle, the kept ones packed in table order.
  logic rank_busy_q;
  logic [TableGroupW-1:0] rank_group_q;
  logic lanes_valid_q;
  logic lanes_last_q;
  logic [Lanes-1:0] lanes_keep_q;
  logic [Lanes-1:0] lanes_crc_q;
  logic pack_valid_q;
  logic pack_last_q;
  logic [Lanes-1:0] pack_crc_q;
  logic [LaneW:0] pack_count_q;
  logic [RankPadW-1:0] rank_crc_q;
  logic [KW-1:0] rank_count_q;
  logic rank_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_busy_q   <= 1'b0;
      rank_group_q  <= '0;
      lanes_valid_q <= 1'b0;
      lanes_last_q  <= 1'b0;
      pack_valid_q  <= 1'b0;
      pack_last_q   <= 1'b0;
      rank_done_q   <= 1'b0;
      rank_count_q  <= '0;
    end else begin
      lanes_valid_q <= rank_busy_q && !start_i;
      lanes_last_q  <= rank_busy_q && rank_group_q == TableGroupW'(TableGroups - 1);
      pack_valid_q  <= lanes_valid_q && !start_i;
      pack_last_q   <= lanes_last_q;
      if (start_i) begin
        rank_busy_q  <= 1'b1;
        rank_group_q <= '0;
        rank_done_q  <= 1'b0;
        rank_count_q <= '0;
      end else begin
        if (rank_busy_q) begin
          rank_group_q <= rank_group_q + 1'b1;
          if (rank_group_q == TableGroupW'(TableGroups - 1)) rank_busy_q <= 1'b0;
        end
        if (pack_valid_q) begin
          rank_count_q <= rank_count_q + KW'(pack_count_q);
          if (pack_last_q) rank_done_q <= 1'b1;
        end
      end
    end
  end

  // Entries at or past 140 carry CRC bits, so the flag of every table entry is a constant
  function automatic logic [TableW-1:0] crc_entries();
    logic [TableW-1:0] flags;
    flags = '0;
    for (int unsigned t = 0; t < NumInterleaver; t++) begin
      flags[t] = InputInterleaver[t] >= InterleaverW'(CrcBitsFirst);
    end
    return flags;
  endfunction

  localparam logic [TableW-1:0] CrcEntries = crc_entries();

  always_ff @(posedge clk_i) begin
    lanes_keep_q <= keep[rank_group_q*Lanes+:Lanes];
    lanes_crc_q  <= CrcEntries[rank_group_q*Lanes+:Lanes];
  end

  // Kept CRC flags packed to the bottom, registered ahead of the merge
  logic [Lanes-1:0] packed_crc;
  logic [Lanes-1:0][LaneW:0] keep_below;
  logic [LaneW:0] keep_count;

  gsk_prefix_count #(
      .Width (Lanes),
      .CountW(LaneW + 1)
  ) u_pack (
      .bits_i (lanes_keep_q),
      .below_o(keep_below),
      .total_o(keep_count)
  );

  always_comb begin
    packed_crc = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (lanes_keep_q[lane] && lanes_crc_q[lane]) packed_crc[LaneW'(keep_below[lane])] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    pack_crc_q   <= packed_crc;
    pack_count_q <= keep_count;
    if (start_i) rank_crc_q <= '0;
    else if (pack_valid_q) rank_crc_q <= rank_crc_q | (RankPadW'(pack_crc_q) << rank_count_q);
  end

  assign rank_valid_o = rank_done_q;
  assign rank_crc_o   = rank_crc_q[MaxK-1:0];

  // CRC START STATE
  // One shift a cycle from the state of the 24 ones, A times.
  logic [AW-1:0] init_steps_q;
  logic init_busy_q;
  logic [DciCrcLen-1:0] init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_steps_q <= '0;
      init_busy_q  <= 1'b0;
    end else if (start_i) begin
      init_steps_q <= a_i;
      init_busy_q  <= 1'b1;
    end else if (init_busy_q) begin
      if (init_steps_q == '0) init_busy_q <= 1'b0;
      else init_steps_q <= init_steps_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) init_q <= CrcOnes;
    else if (init_busy_q && init_steps_q != '0) init_q <= crc_shift(init_q);
  end

  assign crc_init_valid_o = !init_busy_q;
  assign crc_init_o = init_q;

`ifndef SYNTHESIS
  kept_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rank_done_q && !start_i |-> rank_count_q == k_i);
  source_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q |-> (source_crc || source_index < a_i));
  scan_ends_with_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_valid && scan_last |-> pick_rank_q + (pick_valid_q ? 2 : 1) == k_i);
  unused_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !scan_busy);
`endif

endmodule
