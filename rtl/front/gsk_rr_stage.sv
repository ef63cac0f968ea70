// Staging rows that combine recovered LLRs in code order and copy them deinterleaved to a core.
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
    input  logic                                                                 shorten_i,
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
    output logic                                                                 copy_done_o,
    output logic [                    gsk_pkg::ScaleW-1:0]                       scale_o
);

  import gsk_pkg::*;
  import gsk_tables_pkg::*;

  localparam int unsigned NMax = cfg_n_max(Cfg);
  localparam int unsigned NMaxLog2 = Cfg.NMaxLog2;
  localparam int unsigned Lanes = LlrPerBeat;
  localparam int unsigned CodeRows = NMax / Lanes;
  localparam int unsigned CodeRowW = $clog2(CodeRows);
  localparam int unsigned NLog2Min = 5;
  localparam int unsigned Sizes = NMaxLog2 - NLog2Min + 1;
  localparam int unsigned SizeIndexW = $clog2(Sizes);
  localparam int unsigned RowLlrs = cfg_chan_row_llrs(Cfg);
  localparam int unsigned ChanRows = cfg_chan_rows(Cfg);
  localparam int unsigned ChanRowW = $clog2(ChanRows);
  localparam int unsigned RowLlrsLog2 = $clog2(RowLlrs);
  localparam int unsigned SumW = RecLlrW + 1;
  localparam gsk_subblock_t SubblockInverse = subblock_inverse();

  // Code position that feeds recovered LLR d for N = 2^n: the inverse of J(n) of TS 38.212
  // section 5.4.1.1
  function automatic int unsigned code_position(int unsigned entry, int unsigned n_log2);
    int unsigned block_log2;
    block_log2 = n_log2 - NLog2Min;
    return (int'(SubblockInverse[entry>>block_log2]) << block_log2) |
        (entry & ((1 << block_log2) - 1));
  endfunction

  // Channel rows that a code of 2^n LLRs fills
  function automatic int unsigned rows_of_size(int unsigned n_log2);
    return (n_log2 > RowLlrsLog2) ? (1 << (n_log2 - RowLlrsLog2)) : 1;
  endfunction

  // INPUT ROW
  logic                             row_valid_q;
  logic [CodeRowW-1:0]              row_q;
  logic [   Lanes-1:0]              row_mask_q;
  logic [   Lanes-1:0][RecLlrW-1:0] row_llr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) row_valid_q <= 1'b0;
    else row_valid_q <= chunk_valid_i && !clear_i;
  end

  always_ff @(posedge clk_i) begin
    row_q      <= CodeRowW'(chunk_row_i);
    row_mask_q <= chunk_mask_i;
    row_llr_q  <= chunk_llr_i;
  end

  // LANE ADDERS
  // Rows hold recovered LLRs in code order, so a gathered row of 16 lands on one staging row
  // lane by lane and writes never collide. The read-add-write of a row takes one cycle, so a
  // row that comes back in the next cycle reads the new sum.
  logic [CodeRows-1:0][  Lanes-1:0][RecLlrW-1:0] stage_q;
  logic [   Lanes-1:0][RecLlrW-1:0]              current;
  logic [   Lanes-1:0][RecLlrW-1:0]              sum;

  assign current = stage_q[row_q];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_adder
    logic signed [SumW-1:0] wide;

    assign wide = SumW'($signed(current[lane])) + SumW'($signed(row_llr_q[lane]));

    always_comb begin
      if (wide > SumW'(RecLlrMax)) sum[lane] = RecLlrW'(RecLlrMax);
      else if (wide < -SumW'(RecLlrMax)) sum[lane] = -RecLlrW'(RecLlrMax);
      else sum[lane] = RecLlrW'(wide);
    end
  end

  // STAGING ROWS
  for (genvar row = 0; row < CodeRows; row++) begin : g_row
    logic hit;

    assign hit = row_valid_q && (row_q == CodeRowW'(row));

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      always_ff @(posedge clk_i) begin
        if (clear_i) stage_q[row][lane] <= '0;
        else if (hit && row_mask_q[lane]) stage_q[row][lane] <= sum[lane];
      end
    end
  end

  assign idle_o = !row_valid_q && !chunk_valid_i;

  // COPY TO THE CORE
  logic                               copy_busy_q;
  logic [  ChanRowW-1:0]              copy_row_q;
  logic [  ChanRowW-1:0]              copy_last;
  logic                               out_valid_q;
  logic                               out_last_q;
  logic [  ChanRowW-1:0]              out_row_q;
  logic [   RowLlrs-1:0][RecLlrW-1:0] out_data_q;
  logic [   RowLlrs-1:0][RecLlrW-1:0] deinterleaved;
  logic [      NMax-1:0][RecLlrW-1:0] stage_flat;
  logic [SizeIndexW-1:0]              size_index;

  assign stage_flat = stage_q;
  assign size_index = SizeIndexW'(n_log2_i - NLog2W'(NLog2Min));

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

  // Deinterleaving
  // Every output lane picks from a fixed set of code positions, one per code size and row.
  for (genvar lane = 0; lane < RowLlrs; lane++) begin : g_out
    logic [Sizes-1:0][RecLlrW-1:0] by_size;

    for (genvar size = 0; size < Sizes; size++) begin : g_size
      localparam int unsigned NLog2 = size + NLog2Min;
      localparam int unsigned Rows = rows_of_size(NLog2);

      if (lane >= (1 << NLog2)) begin : g_unused
        assign by_size[size] = '0;
      end else if (Rows == 1) begin : g_one
        assign by_size[size] = stage_flat[code_position(lane, NLog2)];
      end else begin : g_rows
        logic [Rows-1:0][RecLlrW-1:0] source;

        for (genvar row = 0; row < Rows; row++) begin : g_source
          assign source[row] = stage_flat[code_position(row*RowLlrs+lane, NLog2)];
        end

        assign by_size[size] = source[copy_row_q[$clog2(Rows)-1:0]];
      end
    end

    assign deinterleaved[lane] = by_size[size_index];
  end

  always_ff @(posedge clk_i) begin
    out_row_q  <= copy_row_q;
    out_data_q <= deinterleaved;
  end

  // LLR SCALE
  // A shortening fill is the only recovered LLR at +63 in shortening mode, because channel
  // LLRs stay within 31 and shortening never combines, so the value marks the fill. Lanes at
  // or beyond N already read 0. The tree is registered after its first 16-lane sums.
  localparam int unsigned Groups = RowLlrs / Lanes;
  localparam int unsigned GroupW = $clog2(Lanes * RecLlrMax + 1);

  logic [Groups-1:0][GroupW-1:0] group_sum;
  logic [Groups-1:0][GroupW-1:0] group_sum_q;
  logic [ScaleW-1:0]             row_sum;
  logic [ScaleW-1:0]             scale_q;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_sum[g] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        logic signed [RecLlrW-1:0] value;
        logic        [RecLlrW-1:0] magnitude;
        value = deinterleaved[g*Lanes+lane];
        magnitude = value[RecLlrW-1] ? RecLlrW'(-value) : RecLlrW'(value);
        if (shorten_i && value == RecLlrW'(RecLlrMax)) magnitude = '0;
        group_sum[g] += GroupW'(magnitude);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_sum_q <= group_sum;
  end

  always_comb begin
    row_sum = '0;
    for (int unsigned g = 0; g < Groups; g++) row_sum += ScaleW'(group_sum_q[g]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scale_q <= '0;
    else if (copy_i) scale_q <= '0;
    else if (out_valid_q) scale_q <= scale_q + row_sum;
  end

  assign scale_o = scale_q;

  assign chan_wr_valid_o = out_valid_q ? core_i : '0;
  assign chan_wr_slot_o = slot_i;
  assign chan_wr_row_o = out_row_q;
  assign chan_wr_data_o = out_data_q;
  assign copy_done_o = out_valid_q && out_last_q;

`ifndef SYNTHESIS
  copy_after_scatter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_i |-> idle_o && !copy_busy_q);
  size_in_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_valid_i || copy_busy_q |-> n_log2_i >= NLog2W'(NLog2Min) &&
      n_log2_i <= NLog2W'(NMaxLog2));
  row_in_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_valid_i |-> 32'(chunk_row_i) < (1 << n_log2_i) / Lanes);
  scale_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_done_o |=> 32'(scale_q) <= RecLlrMax * (1 << n_log2_i));

  // Only a fill may reach +63 in shortening mode, which the scale mask relies on.
  logic chunk_in_channel_range;

  always_comb begin
    chunk_in_channel_range = 1'b1;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (chunk_llr_i[lane] != RecLlrW'(RecLlrMax) && $signed(
              chunk_llr_i[lane]
          ) > $signed(
              RecLlrW'(ChanLlrMax)
          ))
        chunk_in_channel_range = 1'b0;
    end
  end

  fill_marks_shortening :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_valid_i && shorten_i |-> chunk_in_channel_range);
`endif

endmodule
