// Staging array that deinterleaves and combines recovered LLRs and copies them to a core.
module gsk_rr_stage #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge
) (
    input  logic                                                                 clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                                 clear_i,
    input  logic [                    gsk_pkg::NLog2W-1:0]                       n_log2_i,
    input  logic                                                                 chunk_valid_i,
    input  logic [                                    5:0]                       chunk_row_i,
    input  logic [                gsk_pkg::LlrPerBeat-1:0]                       chunk_mask_i,
    input  logic [                gsk_pkg::LlrPerBeat-1:0][gsk_pkg::RecLlrW-1:0] chunk_llr_i,
    output logic                                                                 idle_o,
    input  logic                                                                 copy_i,
    input  logic [                  gsk_pkg::MaxCores-1:0]                       core_i,
    input  logic                                                                 slot_i,
    output logic [                  gsk_pkg::MaxCores-1:0]                       chan_wr_valid_o,
    output logic                                                                 chan_wr_slot_o,
    output logic [$clog2(gsk_pkg::cfg_chan_rows(Cfg))-1:0]                       chan_wr_row_o,
    output logic [    gsk_pkg::cfg_chan_row_llrs(Cfg)-1:0][gsk_pkg::RecLlrW-1:0] chan_wr_data_o,
    output logic                                                                 copy_done_o
);

  import gsk_pkg::*;
  import gsk_tables_pkg::*;

  localparam int unsigned NMax = cfg_n_max(Cfg);
  localparam int unsigned NMaxLog2 = Cfg.NMaxLog2;
  localparam int unsigned Lanes = LlrPerBeat;
  localparam int unsigned CodeRows = 64;  // rows of 16 code positions at N = 1,024
  localparam int unsigned NLog2Min = 5;
  localparam int unsigned Sizes = NMaxLog2 - NLog2Min + 1;
  localparam int unsigned RowLlrs = cfg_chan_row_llrs(Cfg);
  localparam int unsigned ChanRows = cfg_chan_rows(Cfg);
  localparam int unsigned ChanRowW = $clog2(ChanRows);
  localparam int unsigned RowLlrsLog2 = $clog2(RowLlrs);
  localparam int unsigned SumW = RecLlrW + 1;
  localparam gsk_subblock_t SubblockInverse = subblock_inverse();

  // Code position of staging entry d for N = 2^n: the inverse of J(n) of TS 38.212 section 5.4.1.1
  function automatic int unsigned code_position(int unsigned entry, int unsigned n_log2);
    int unsigned block_log2;
    block_log2 = n_log2 - NLog2Min;
    return (int'(SubblockInverse[entry>>block_log2]) << block_log2) |
        (entry & ((1 << block_log2) - 1));
  endfunction

  // INPUT ROW
  logic row_valid_q;
  logic [CodeRows-1:0] row_hot_q;
  logic [Lanes-1:0] row_mask_q;
  logic [Lanes-1:0][RecLlrW-1:0] row_llr_q;
  logic [Sizes-1:0] size_hot;

  always_comb begin
    for (int unsigned size = 0; size < Sizes; size++) begin
      size_hot[size] = n_log2_i == NLog2W'(size + NLog2Min);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) row_valid_q <= 1'b0;
    else row_valid_q <= chunk_valid_i && !clear_i;
  end

  always_ff @(posedge clk_i) begin
    row_hot_q  <= CodeRows'(1) << chunk_row_i;
    row_mask_q <= chunk_mask_i;
    row_llr_q  <= chunk_llr_i;
  end

  // STAGING ENTRIES
  // Every entry adds the lane that maps to it, with saturation at +-63.
  logic [NMax-1:0][RecLlrW-1:0] stage_q;

  for (genvar entry = 0; entry < NMax; entry++) begin : g_entry
    logic [Sizes-1:0] hit;
    logic [Sizes-1:0][RecLlrW-1:0] source;
    logic signed [RecLlrW-1:0] addend;
    logic signed [SumW-1:0] sum;
    logic signed [RecLlrW-1:0] saturated;

    for (genvar size = 0; size < Sizes; size++) begin : g_size
      if (entry < (1 << (size + NLog2Min))) begin : g_used
        localparam int unsigned Position = code_position(entry, size + NLog2Min);
        assign hit[size] = size_hot[size] && row_hot_q[Position/Lanes] &&
            row_mask_q[Position%Lanes];
        assign source[size] = row_llr_q[Position%Lanes];
      end else begin : g_unused
        assign hit[size] = 1'b0;
        assign source[size] = '0;
      end
    end

    always_comb begin
      addend = '0;
      for (int unsigned size = 0; size < Sizes; size++) begin
        if (hit[size]) addend = source[size];
      end
      sum = SumW'($signed(stage_q[entry])) + SumW'(addend);
      if (sum > SumW'(RecLlrMax)) saturated = RecLlrW'(RecLlrMax);
      else if (sum < -SumW'(RecLlrMax)) saturated = -RecLlrW'(RecLlrMax);
      else saturated = RecLlrW'(sum);
    end

    always_ff @(posedge clk_i) begin
      if (clear_i) stage_q[entry] <= '0;
      else if (row_valid_q && |hit) stage_q[entry] <= saturated;
    end
  end

  assign idle_o = !row_valid_q && !chunk_valid_i;

  // COPY TO THE CORE
  logic copy_busy_q;
  logic [ChanRowW-1:0] copy_row_q;
  logic [ChanRowW-1:0] copy_last;
  logic out_valid_q;
  logic out_last_q;
  logic [ChanRowW-1:0] out_row_q;
  logic [RowLlrs-1:0][RecLlrW-1:0] out_data_q;

  // Codes shorter than a row still take one row
  assign copy_last = (n_log2_i > NLog2W'(RowLlrsLog2)) ?
      ChanRowW'((ChanRows >> (NMaxLog2 - int'(n_log2_i))) - 1) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_busy_q <= 1'b0;
      copy_row_q  <= '0;
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= copy_busy_q;
      out_last_q  <= copy_busy_q && copy_row_q == copy_last;
      if (copy_i) begin
        copy_busy_q <= 1'b1;
        copy_row_q  <= '0;
      end else if (copy_busy_q) begin
        copy_row_q <= copy_row_q + 1'b1;
        if (copy_row_q == copy_last) copy_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_row_q  <= copy_row_q;
    out_data_q <= stage_q[copy_row_q*RowLlrs+:RowLlrs];
  end

  assign chan_wr_valid_o = out_valid_q ? core_i : '0;
  assign chan_wr_slot_o = slot_i;
  assign chan_wr_row_o = out_row_q;
  assign chan_wr_data_o = out_data_q;
  assign copy_done_o = out_valid_q && out_last_q;

`ifndef SYNTHESIS
  copy_after_scatter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_i |-> idle_o && !copy_busy_q);
  size_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chunk_valid_i |-> $onehot(
      size_hot
  ) && 32'(chunk_row_i) < (1 << n_log2_i) / Lanes);
`endif

endmodule
