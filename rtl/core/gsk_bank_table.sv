// Per-stage bank pointers, reference counts and free bitmaps of one banked memory.
module gsk_bank_table #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter int unsigned NumStages = Cfg.NMaxLog2,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned StageW = (NumStages > 1) ? $clog2(NumStages) : 1,
    localparam int unsigned CountW = $clog2(NumPaths + 1)
) (
    input  logic                           clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           init_i,
    input  logic [NumPaths-1:0]            active_i,
    input  logic [  StageW-1:0]            lookup_stage_i,
    output logic [NumPaths-1:0][PathW-1:0] lookup_bank_o,
    input  logic                           alloc_valid_i,
    input  logic [  StageW-1:0]            alloc_stage_i,
    input  logic [NumPaths-1:0]            alloc_mask_i,
    output logic [NumPaths-1:0][PathW-1:0] alloc_bank_o,
    input  logic                           clone_valid_i,
    input  logic [NumPaths-1:0][PathW-1:0] clone_parent_i,
    input  logic [NumPaths-1:0]            clone_active_i
);

  typedef logic [PathW-1:0] bank_t;

  // TABLES
  logic  [ NumPaths-1:0]                           active_q;
  bank_t [NumStages-1:0][NumPaths-1:0]             pointer_q;  // [stage][path]
  logic  [NumStages-1:0][NumPaths-1:0][CountW-1:0] count_q;  // [stage][bank]
  logic  [NumStages-1:0][NumPaths-1:0]             free_q;  // [stage][bank]

  assign lookup_bank_o = pointer_q[lookup_stage_i];

  // ALLOCATION
  // A writer keeps its bank only when it is the lowest-index sharer and every sharer writes.
  typedef logic [NumPaths-1:0] path_mask_t;

  bank_t      [NumPaths-1:0]             alloc_old;
  path_mask_t [NumPaths-1:0]             alloc_share;
  path_mask_t [NumPaths-1:0]             alloc_user;
  bank_t      [NumPaths-1:0]             alloc_order;
  logic       [NumPaths-1:0][CountW-1:0] alloc_free_rank;
  logic       [NumPaths-1:0][CountW-1:0] alloc_old_count;
  path_mask_t                            alloc_old_free;
  path_mask_t                            alloc_move;
  logic       [NumPaths-1:0][CountW-1:0] move_rank;
  path_mask_t                            bank_taken;
  logic       [NumPaths-1:0][CountW-1:0] bank_leaving;
  logic       [NumPaths-1:0][CountW-1:0] alloc_count;
  path_mask_t                            alloc_free;
  logic       [  CountW-1:0]             demand;
  logic       [  CountW-1:0]             supply;

  function automatic logic [CountW-1:0] count_ones(path_mask_t bits);
    logic [CountW-1:0] total;
    total = '0;
    for (int unsigned l = 0; l < NumPaths; l++) total += CountW'(bits[l]);
    return total;
  endfunction

  function automatic path_mask_t below(int unsigned index);
    return NumPaths'((1 << index) - 1);
  endfunction

  // TABLE VIEWS OF EVERY STAGE
  // These depend on the tables only, so they settle before the request arrives and the request
  // path starts at one stage multiplexer.
  path_mask_t [NumStages-1:0][NumPaths-1:0]             share;  // [stage][path]: sharers
  path_mask_t [NumStages-1:0][NumPaths-1:0]             user;  // [stage][bank]: its paths
  logic       [NumStages-1:0][NumPaths-1:0][CountW-1:0] free_rank;  // free banks below a bank
  bank_t      [NumStages-1:0][NumPaths-1:0]             free_order;  // [stage][n]: n-th free bank

  always_comb begin
    free_order = '0;
    for (int unsigned s = 0; s < NumStages; s++) begin
      for (int unsigned l = 0; l < NumPaths; l++) begin
        for (int unsigned k = 0; k < NumPaths; k++) begin
          share[s][l][k] = k != l && active_q[k] && pointer_q[s][k] == pointer_q[s][l];
          user[s][l][k]  = pointer_q[s][k] == bank_t'(l);
        end
        free_rank[s][l] = count_ones(free_q[s] & below(l));
        if (free_q[s][l]) free_order[s][free_rank[s][l]] |= bank_t'(l);
      end
    end
  end

  assign alloc_old       = pointer_q[alloc_stage_i];
  assign alloc_share     = share[alloc_stage_i];
  assign alloc_user      = user[alloc_stage_i];
  assign alloc_order     = free_order[alloc_stage_i];
  assign alloc_free_rank = free_rank[alloc_stage_i];
  assign alloc_old_count = count_q[alloc_stage_i];
  assign alloc_old_free  = free_q[alloc_stage_i];

  // REQUEST PATH
  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      alloc_move[l] = alloc_mask_i[l] && |(alloc_share[l] & (below(l) | ~alloc_mask_i));
    end
    demand = count_ones(alloc_move);
    supply = count_ones(alloc_old_free);
    for (int unsigned l = 0; l < NumPaths; l++) begin
      move_rank[l]    = count_ones(alloc_move & below(l));
      alloc_bank_o[l] = alloc_move[l] ? alloc_order[move_rank[l]] : alloc_old[l];
    end
  end

  // NEXT COUNTS
  // A moving writer leaves a bank that keeps its lowest writer or a reader, so an allocation
  // never frees a bank.
  always_comb begin
    for (int unsigned b = 0; b < NumPaths; b++) begin
      bank_taken[b]   = alloc_old_free[b] && alloc_free_rank[b] < demand;
      bank_leaving[b] = count_ones(alloc_move & alloc_user[b]);
      alloc_count[b]  = bank_taken[b] ? CountW'(1) : alloc_old_count[b] - bank_leaving[b];
      alloc_free[b]   = !bank_taken[b] && alloc_old_count[b] == bank_leaving[b];
    end
  end

  logic  [NumStages-1:0][NumPaths-1:0][CountW-1:0] clone_count;
  bank_t [NumStages-1:0][NumPaths-1:0]             clone_pointer;

  // After a clone every bank is counted again from the new paths that point to it.
  always_comb begin
    for (int unsigned s = 0; s < NumStages; s++) begin
      for (int unsigned l = 0; l < NumPaths; l++) begin
        clone_pointer[s][l] = pointer_q[s][clone_parent_i[l]];
      end
      for (int unsigned b = 0; b < NumPaths; b++) begin
        clone_count[s][b] = '0;
        for (int unsigned l = 0; l < NumPaths; l++) begin
          if (clone_active_i[l] && clone_pointer[s][l] == bank_t'(b))
            clone_count[s][b] += CountW'(1);
        end
      end
    end
  end

  // UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= '0;
      pointer_q <= '0;
      count_q   <= '0;
      free_q    <= '1;
    end else if (init_i) begin
      active_q  <= NumPaths'(1);
      pointer_q <= '0;
      count_q   <= '0;
      free_q    <= '1;
      for (int unsigned s = 0; s < NumStages; s++) begin
        count_q[s][0] <= CountW'(1);
        free_q[s][0]  <= 1'b0;
      end
    end else if (clone_valid_i) begin
      active_q <= clone_active_i;
      for (int unsigned s = 0; s < NumStages; s++) begin
        for (int unsigned l = 0; l < NumPaths; l++) begin
          if (clone_active_i[l]) pointer_q[s][l] <= clone_pointer[s][l];
        end
        for (int unsigned b = 0; b < NumPaths; b++) begin
          count_q[s][b] <= clone_count[s][b];
          free_q[s][b]  <= clone_count[s][b] == '0;
        end
      end
    end else if (alloc_valid_i) begin
      for (int unsigned l = 0; l < NumPaths; l++) begin
        if (alloc_mask_i[l]) pointer_q[alloc_stage_i][l] <= alloc_bank_o[l];
      end
      for (int unsigned b = 0; b < NumPaths; b++) begin
        count_q[alloc_stage_i][b] <= alloc_count[b];
        free_q[alloc_stage_i][b]  <= alloc_free[b];
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [CountW-1:0] active_count;
  logic [NumStages-1:0][CountW:0] count_sum;
  logic [NumStages-1:0][NumPaths-1:0][CountW-1:0] referenced;  // [stage][bank]
  logic [NumStages-1:0] referenced_counted;  // every count matches its users
  logic [NumStages-1:0] active_banks_used;  // no active path on a zero count
  logic [NumStages-1:0] free_unreferenced;
  logic clone_parents_active;

  always_comb begin
    active_count = '0;
    clone_parents_active = 1'b1;
    for (int unsigned l = 0; l < NumPaths; l++) begin
      active_count += CountW'(active_q[l]);
      if (clone_active_i[l] && !active_q[clone_parent_i[l]]) clone_parents_active = 1'b0;
    end
    for (int unsigned s = 0; s < NumStages; s++) begin
      count_sum[s]          = '0;
      referenced_counted[s] = 1'b1;
      active_banks_used[s]  = 1'b1;
      free_unreferenced[s]  = 1'b1;
      for (int unsigned b = 0; b < NumPaths; b++) begin
        count_sum[s] += (CountW + 1)'(count_q[s][b]);
        referenced[s][b] = '0;
        for (int unsigned l = 0; l < NumPaths; l++) begin
          if (active_q[l] && pointer_q[s][l] == bank_t'(b)) referenced[s][b] += CountW'(1);
        end
        if (referenced[s][b] != count_q[s][b]) referenced_counted[s] = 1'b0;
        if (free_q[s][b] && referenced[s][b] != '0) free_unreferenced[s] = 1'b0;
        if (free_q[s][b] != (count_q[s][b] == '0)) free_unreferenced[s] = 1'b0;
      end
      for (int unsigned l = 0; l < NumPaths; l++) begin
        if (active_q[l] && count_q[s][pointer_q[s][l]] == '0) active_banks_used[s] = 1'b0;
      end
    end
  end

  // Immediate forms, also read by the formal flow.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned s = 0; s < NumStages; s++) begin
        assert (count_sum[s] == (CountW + 1)'(active_count));
        assert (referenced_counted[s]);
        assert (active_banks_used[s]);
        assert (free_unreferenced[s]);
      end
      if (alloc_valid_i && !init_i && !clone_valid_i) begin
        assert (demand <= supply);
        assert ((alloc_mask_i & ~active_q) == '0);
      end
      if (clone_valid_i && !init_i) assert (clone_parents_active);
      assert (!(alloc_valid_i && clone_valid_i));
    end
  end

  for (genvar s = 0; s < NumStages; s++) begin : g_stage_assert
    conservation_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_sum[s] == (CountW + 1)'(active_count));
    counted_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) referenced_counted[s]);
    active_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) active_banks_used[s]);
    free_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_unreferenced[s]);
  end

`ifndef FORMAL
  demand_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i && !init_i |->
      demand <= supply);
  exclusive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_valid_i && clone_valid_i));
  alloc_active_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i && !init_i |->
      (alloc_mask_i & ~active_q) == '0 && active_i == active_q);
  alloc_stage_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |->
      (StageW + 1)'(alloc_stage_i) < (StageW + 1)'(NumStages));
  clone_parent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clone_valid_i && !init_i |->
      clone_parents_active);
`endif
`endif

endmodule
