// Lists the runs of a PDCCH candidate in mapping order, its REG bundles sorted by frequency.
module gsk_rr_order (
    input  logic                                         clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                         start_i,
    input  gsk_pkg::gsk_region_cfg_t                     region_i,
    input  logic                     [gsk_pkg::CceW-1:0] start_cce_i,
    input  logic                     [ gsk_pkg::AlW-1:0] al_log2_i,
    input  logic                                         abort_i,
    output logic                                         run_valid_o,
    input  logic                                         run_ready_i,
    output logic                     [gsk_pkg::CceW-1:0] run_slot_o,
    output logic                     [              6:0] run_offset_o,
    output logic                     [              6:0] run_length_o,
    output logic                                         run_last_o
);

  import gsk_pkg::*;

  localparam int unsigned MaxBundles = 48;  // aggregation level 16 in bundles of 2 REGs
  localparam int unsigned BundleIdxW = $clog2(MaxBundles);
  localparam int unsigned BundleCountW = BundleIdxW + 1;
  localparam int unsigned RegLlrs = 18;
  localparam int unsigned PosW = 10;  // bundle index within a CORESET
  localparam int unsigned PartW = 2;  // bundle within its CCE
  localparam int unsigned ShiftW = 9;
  localparam int unsigned ModSteps = ShiftW;
  localparam int unsigned ThirdMul = 683;  // floor(x / 3) = (x * 683) >> 11 for x < 2048
  localparam int unsigned ThirdShift = 11;

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StModulo,
    StSort,
    StEmit,
    StDrain
  } state_e;

  state_e state_q;

  // REGION GEOMETRY
  gsk_region_cfg_t region_q;
  logic [CceW-1:0] start_cce_q;
  logic [AlW-1:0] al_log2_q;
  logic [2:0] bundle_regs;  // B
  logic [2:0] interleaver_rows;  // R, 1 without interleaving
  logic [1:0] bundles_per_cce;  // 6 / B
  logic [2:0] regs_per_symbol;  // 6 / D
  logic [2:0] bundle_width;  // B / D, resource blocks of a bundle in one symbol

  always_comb begin
    if (region_q.interleaved) begin
      unique case (region_q.bundle_size)
        RegSize2: bundle_regs = 3'd2;
        RegSize3: bundle_regs = 3'd3;
        default:  bundle_regs = 3'd6;
      endcase
      unique case (region_q.interleaver_size)
        RegSize2: interleaver_rows = 3'd2;
        RegSize3: interleaver_rows = 3'd3;
        default:  interleaver_rows = 3'd6;
      endcase
    end else begin
      bundle_regs = 3'd6;
      interleaver_rows = 3'd1;
    end
    unique case (bundle_regs)
      3'd2: bundles_per_cce = 2'd3;
      3'd3: bundles_per_cce = 2'd2;
      default: bundles_per_cce = 2'd1;
    endcase
    unique case (region_q.duration)
      2'd2: regs_per_symbol = 3'd3;
      2'd3: regs_per_symbol = 3'd2;
      default: regs_per_symbol = 3'd6;
    endcase
    unique case ({
      bundle_regs, region_q.duration
    })
      {3'd2, 2'd1} : bundle_width = 3'd2;
      {3'd6, 2'd1} : bundle_width = 3'd6;
      {3'd6, 2'd2} : bundle_width = 3'd3;
      {3'd6, 2'd3} : bundle_width = 3'd2;
      default: bundle_width = 3'd1;
    endcase
  end

  // Floor division by R, which is 1, 2, 3 or 6
  function automatic logic [PosW-1:0] div_rows(logic [PosW-1:0] value, logic [2:0] rows);
    logic [PosW-1:0] half;
    logic [PosW+ThirdShift-1:0] product;
    half = (rows == 3'd6) ? value >> 1 : value;
    product = (PosW + ThirdShift)'(half) * (PosW + ThirdShift)'(ThirdMul);
    unique case (rows)
      3'd1: return value;
      3'd2: return value >> 1;
      default: return PosW'(product >> ThirdShift);
    endcase
  endfunction

  // Product with a factor of at most 7, as shifted adds
  function automatic logic [PosW-1:0] times_small(logic [PosW-1:0] value, logic [2:0] factor);
    return (factor[0] ? value : '0) + (factor[1] ? value << 1 : '0) + (factor[2] ? value << 2 : '0);
  endfunction

  // Setup values
  logic [BundleCountW-1:0] bundles_q;  // bundles of the candidate
  logic [PosW-1:0] region_bundles_q;  // bundles of the CORESET
  logic [PosW-1:0] columns_q;  // C
  logic [PosW+ShiftW-1:0] shift_q;  // reduced modulo the CORESET bundles
  logic [3:0] mod_step_q;

  logic [PosW-1:0] first_bundle;
  logic [PosW-1:0] region_bundles;

  assign first_bundle   = times_small(PosW'(start_cce_q), 3'(bundles_per_cce));
  assign region_bundles = times_small(PosW'(region_q.cce_count), 3'(bundles_per_cce));

  // SORT
  // Bundles enter in index order and are inserted by frequency, one a cycle, a cycle after
  // their frequency is found.
  logic [BundleCountW-1:0] sort_count_q;
  logic [BundleCountW-1:0] inserted_q;
  logic sort_issue;
  logic candidate_valid_q;
  logic [PosW-1:0] candidate_frequency_q;
  logic [CceW-1:0] candidate_cce_q;
  logic [PartW-1:0] candidate_part_q;
  logic [PosW-1:0] column_q;  // c of the current bundle
  logic [2:0] row_q;  // r of the current bundle
  logic [PosW-1:0] row_base_q;  // r * C
  logic [CceW-1:0] cce_q;
  logic [PartW-1:0] part_q;
  logic [PosW:0] frequency_sum;
  logic [PosW-1:0] frequency;

  assign frequency_sum = (PosW + 1)'(row_base_q) + (PosW + 1)'(column_q) + (PosW + 1)'(shift_q);
  assign frequency = (frequency_sum >= (PosW + 1)'(region_bundles_q)) ?
      PosW'(frequency_sum - (PosW + 1)'(region_bundles_q)) : PosW'(frequency_sum);

  logic [MaxBundles-1:0] list_valid_q;
  logic [MaxBundles-1:0][PosW-1:0] list_frequency_q;
  logic [MaxBundles-1:0][CceW-1:0] list_cce_q;
  logic [MaxBundles-1:0][PartW-1:0] list_part_q;
  logic [MaxBundles-1:0] below;
  logic [MaxBundles-1:0] insert_at;  // the new bundle lands on the first entry not below it
  logic [MaxBundles-1:0] valid_above;

  assign sort_issue  = state_q == StSort && sort_count_q != bundles_q;
  assign insert_at   = {below[MaxBundles-2:0], 1'b1};
  assign valid_above = {list_valid_q[MaxBundles-2:0], 1'b0};

  always_comb begin
    for (int unsigned entry = 0; entry < MaxBundles; entry++) begin
      below[entry] = list_valid_q[entry] && list_frequency_q[entry] < candidate_frequency_q;
    end
  end

  // EMIT
  logic [1:0] symbol_q;
  logic [BundleIdxW-1:0] emit_index_q;
  logic emit_last;
  logic emit_load;

  assign emit_last = (symbol_q == region_q.duration - 1'b1) &&
      (BundleCountW'(emit_index_q) == bundles_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      list_valid_q <= '0;
      sort_count_q <= '0;
      inserted_q <= '0;
      candidate_valid_q <= 1'b0;
      mod_step_q <= '0;
      symbol_q <= '0;
      emit_index_q <= '0;
    end else if (abort_i) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) state_q <= StSetup;
        end
        StSetup: begin
          // Without interleaving the shift is zero, so its reduction is skipped
          state_q <= region_q.interleaved ? StModulo : StSort;
          mod_step_q <= 4'(ModSteps);
          list_valid_q <= '0;
          sort_count_q <= '0;
          inserted_q <= '0;
          candidate_valid_q <= 1'b0;
        end
        StModulo: begin
          if (mod_step_q == '0) state_q <= StSort;
          else mod_step_q <= mod_step_q - 1'b1;
        end
        StSort: begin
          candidate_valid_q <= sort_issue;
          if (sort_issue) sort_count_q <= sort_count_q + 1'b1;
          if (candidate_valid_q) begin
            for (int unsigned entry = 0; entry < MaxBundles; entry++) begin
              if (!below[entry]) list_valid_q[entry] <= insert_at[entry] || valid_above[entry];
            end
            inserted_q <= inserted_q + 1'b1;
            if (inserted_q == bundles_q - 1'b1) begin
              state_q <= StEmit;
              symbol_q <= '0;
              emit_index_q <= '0;
            end
          end
        end
        StEmit: begin
          if (emit_load) begin
            if (emit_last) begin
              state_q <= StDrain;
            end else if (BundleCountW'(emit_index_q) == bundles_q - 1'b1) begin
              emit_index_q <= '0;
              symbol_q <= symbol_q + 1'b1;
            end else begin
              emit_index_q <= emit_index_q + 1'b1;
            end
          end
        end
        StDrain: begin
          if (run_ready_i) state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          region_q <= region_i;
          start_cce_q <= start_cce_i;
          al_log2_q <= al_log2_i;
        end
      end
      StSetup: begin
        bundles_q <= BundleCountW'(bundles_per_cce) << al_log2_q;
        region_bundles_q <= region_bundles;
        columns_q <= div_rows(region_bundles, interleaver_rows);
        column_q <= div_rows(first_bundle, interleaver_rows);
        row_q <= 3'(first_bundle - times_small(
            div_rows(first_bundle, interleaver_rows), interleaver_rows
        ));
        shift_q <= region_q.interleaved ? (PosW + ShiftW)'(region_q.shift_index) : '0;
        cce_q <= start_cce_q;
        part_q <= '0;
        row_base_q <= '0;
      end
      StModulo: begin
        // Restoring remainder, one quotient bit a cycle
        if (shift_q >= ((PosW + ShiftW)'(region_bundles_q) << mod_step_q)) begin
          shift_q <= shift_q - ((PosW + ShiftW)'(region_bundles_q) << mod_step_q);
        end
        row_base_q <= times_small(columns_q, row_q);
      end
      StSort: begin
        candidate_frequency_q <= frequency;
        candidate_cce_q <= cce_q;
        candidate_part_q <= part_q;
        for (int unsigned entry = 0; entry < MaxBundles; entry++) begin
          if (candidate_valid_q && !below[entry] && insert_at[entry]) begin
            list_frequency_q[entry] <= candidate_frequency_q;
            list_cce_q[entry] <= candidate_cce_q;
            list_part_q[entry] <= candidate_part_q;
          end else if (candidate_valid_q && !below[entry] && entry > 0) begin
            list_frequency_q[entry] <= list_frequency_q[(entry+MaxBundles-1)%MaxBundles];
            list_cce_q[entry] <= list_cce_q[(entry+MaxBundles-1)%MaxBundles];
            list_part_q[entry] <= list_part_q[(entry+MaxBundles-1)%MaxBundles];
          end
        end
        if (sort_issue) begin
          if (row_q == interleaver_rows - 1'b1) begin
            row_q <= '0;
            row_base_q <= '0;
            column_q <= column_q + 1'b1;
          end else begin
            row_q <= row_q + 1'b1;
            row_base_q <= row_base_q + columns_q;
          end
          if (part_q == PartW'(bundles_per_cce - 1'b1)) begin
            part_q <= '0;
            cce_q  <= cce_q + 1'b1;
          end else begin
            part_q <= part_q + 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  // RUN OUTPUT
  // Runs leave through a register, so the bundle list and the offset products are off the
  // path from the gather's ready back to the emit index.
  logic [CceW-1:0] emit_cce;
  logic [PartW-1:0] emit_part;
  logic [3:0] emit_reg;
  logic run_valid_q;
  logic [CceW-1:0] run_slot_q;
  logic [6:0] run_offset_q;
  logic [6:0] run_length_q;
  logic run_last_q;

  assign emit_cce = list_cce_q[emit_index_q];
  assign emit_part = list_part_q[emit_index_q];
  assign emit_reg = 4'(times_small(
      PosW'(symbol_q), regs_per_symbol
  ) + times_small(
      PosW'(emit_part), bundle_width
  ));
  assign emit_load = state_q == StEmit && (!run_valid_q || run_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
    end else if (abort_i) begin
      run_valid_q <= 1'b0;
    end else if (emit_load) begin
      run_valid_q <= 1'b1;
    end else if (run_ready_i) begin
      run_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_load) begin
      run_slot_q   <= region_q.base_slot + emit_cce;
      run_offset_q <= 7'(emit_reg) * 7'(RegLlrs);
      run_length_q <= 7'(bundle_width) * 7'(RegLlrs);
      run_last_q   <= emit_last;
    end
  end

  assign run_valid_o  = run_valid_q;
  assign run_slot_o   = run_slot_q;
  assign run_offset_o = run_offset_q;
  assign run_length_o = run_length_q;
  assign run_last_o   = run_last_q;

`ifndef SYNTHESIS
  legal_geometry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSetup |-> region_q.duration inside {2'd1, 2'd2, 2'd3} &&
      region_q.cce_count != '0 && (int'(bundles_per_cce) << al_log2_q) <= MaxBundles &&
      (!region_q.interleaved || region_bundles % PosW'(interleaver_rows) == '0));
  bundle_fits_duration :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSetup && region_q.interleaved |->
      (region_q.duration == 2'd3) == (region_q.bundle_size == RegSize3) ||
      region_q.bundle_size == RegSize6);
  candidate_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSetup |-> int'(start_cce_q) + (1 << al_log2_q) <= int'(region_q.cce_count));
  shift_reduced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSort |-> shift_q < (PosW + ShiftW)'(region_bundles_q));
  run_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_valid_o && !run_ready_i && !abort_i |=> run_valid_o && $stable(
      run_slot_o
  ) && $stable(
      run_offset_o
  ));
`endif

endmodule
