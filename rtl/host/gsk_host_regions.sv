// Region registers of the host interface: slots, map, ring mask, legality, overlap and release.
module gsk_host_regions #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NumRings = gsk_host_pkg::NumRings,
    localparam int unsigned NumRegions = gsk_pkg::NumRegions,
    localparam int unsigned AddrW = gsk_pkg::AxilAddrW,
    localparam int unsigned DataW = gsk_pkg::AxilDataW,
    localparam int unsigned OccW = gsk_pkg::OccW
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // register bus
    input  logic               wr_valid_i,
    input  logic [  AddrW-1:0] wr_addr_i,
    input  logic [  DataW-1:0] wr_data_i,
    input  logic [DataW/8-1:0] wr_strb_i,
    output logic               wr_hit_o,
    input  logic [  AddrW-1:0] rd_addr_i,
    output logic [  DataW-1:0] rd_data_o,
    output logic               rd_hit_o,

    // regions
    output gsk_pkg::gsk_region_cfg_t [NumRegions-1:0]               region_cfg_o,
    output logic                     [NumRegions-1:0]               region_legal_o,
    output logic                     [NumRegions-1:0]               region_overlap_o,
    output logic                     [NumRegions-1:0][NumRings-1:0] region_ring_mask_o,
    output logic                     [NumRegions-1:0]               force_release_o,
    input  logic                     [NumRegions-1:0][    OccW-1:0] occasion_i
);

  // ADDRESS MAP
  // Region blocks at 0x200 + 0x10 k, ring masks at 0x240 + 0x4 k.
  localparam logic [AddrW-7:0] RegionBlockTag = 6'b001000;
  localparam logic [AddrW-5:0] RegionRingsTag = 8'h24;

  localparam logic [3:0] RegionSlots = 4'h0;
  localparam logic [3:0] RegionMap = 4'h4;
  localparam logic [3:0] RegionOccasion = 4'h8;
  localparam logic [3:0] RegionRelease = 4'hC;

  localparam int unsigned CceW = gsk_pkg::CceW;
  localparam int unsigned CceSlots = gsk_pkg::cfg_cce_slots(Cfg);
  localparam int unsigned ShiftIndexMax = 274;

  // WRITE DECODE
  logic [DataW-1:0] write_mask;
  // Only FORCE and OCCASION read this.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DataW-1:0] write_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             wr_block;
  logic             wr_rings;
  logic [      1:0] wr_region;
  logic [      1:0] wr_rings_region;
  logic [      3:0] wr_offset;

  assign write_mask      = gsk_host_pkg::strobe_mask(wr_strb_i);

  assign write_bits      = wr_data_i & write_mask;
  assign wr_block        = (wr_addr_i[AddrW-1:6] == RegionBlockTag);
  assign wr_rings        = (wr_addr_i[AddrW-1:4] == RegionRingsTag);
  assign wr_region       = wr_addr_i[5:4];
  assign wr_rings_region = wr_addr_i[3:2];
  assign wr_offset       = wr_addr_i[3:0];
  assign wr_hit_o        = wr_block || wr_rings;

  // LEGALITY
  // n mod 3 by the sum of base-4 digits, since 4 is 1 modulo 3.
  function automatic logic multiple_of_three(input logic [CceW-1:0] value);
    logic [3:0] digit_sum;
    digit_sum = 4'(value[1:0]) + 4'(value[3:2]) + 4'(value[5:4]) + 4'(value[7:6]);
    return (digit_sum == 4'd0) || (digit_sum == 4'd3) || (digit_sum == 4'd6)
        || (digit_sum == 4'd9) || (digit_sum == 4'd12);
  endfunction

  function automatic logic region_is_legal(input gsk_pkg::gsk_region_cfg_t region);
    logic bundle_ok;
    logic size_ok;
    logic even_ok;
    logic three_ok;
    logic even_needed;
    logic three_needed;
    logic range_ok;
    range_ok = (region.cce_count != '0)
        && ((9'(region.base_slot) + 9'(region.cce_count)) <= 9'(CceSlots))
        && (region.duration != 2'd0) && (32'(region.shift_index) <= ShiftIndexMax);
    if (region.duration == 2'd3) begin
      bundle_ok = (region.bundle_size == gsk_pkg::RegSize3)
          || (region.bundle_size == gsk_pkg::RegSize6);
    end else begin
      bundle_ok = (region.bundle_size == gsk_pkg::RegSize2)
          || (region.bundle_size == gsk_pkg::RegSize6);
    end
    size_ok = (region.interleaver_size == gsk_pkg::RegSize2)
        || (region.interleaver_size == gsk_pkg::RegSize3)
        || (region.interleaver_size == gsk_pkg::RegSize6);
    even_needed = (region.bundle_size != gsk_pkg::RegSize3)
        && (region.interleaver_size != gsk_pkg::RegSize3);
    three_needed = (region.bundle_size != gsk_pkg::RegSize2)
        && (region.interleaver_size != gsk_pkg::RegSize2);
    even_ok = !even_needed || !region.cce_count[0];
    three_ok = !three_needed || multiple_of_three(region.cce_count);
    return range_ok && (!region.interleaved || (bundle_ok && size_ok && even_ok && three_ok));
  endfunction

  // The sums are one bit wider than the slot fields, so a range that ends past the buffer
  // still compares correctly.
  function automatic logic slots_overlap(
      input logic [CceW-1:0] low_base, input logic [CceW-1:0] low_count,
      input logic [CceW-1:0] high_base, input logic [CceW-1:0] high_count);
    logic [CceW:0] low_end;
    logic [CceW:0] high_end;
    low_end  = (CceW + 1)'(low_base) + (CceW + 1)'(low_count);
    high_end = (CceW + 1)'(high_base) + (CceW + 1)'(high_count);
    return (low_count != '0) && (high_count != '0)
        && ((CceW + 1)'(high_base) < low_end) && ((CceW + 1)'(low_base) < high_end);
  endfunction

  // REGISTERS
  gsk_pkg::gsk_region_cfg_t [NumRegions-1:0]               region_q;
  logic                     [NumRegions-1:0]               region_legal_q;
  logic                     [NumRegions-1:0]               region_overlap_q;
  logic                     [NumRegions-1:0][NumRings-1:0] ring_mask_q;
  logic                     [NumRegions-1:0]               force_q;
  logic                     [NumRegions-1:0][    OccW-1:0] force_occasion_q;
  logic                     [NumRegions-1:0]               overlap;

  // Of two overlapping regions the higher-numbered one is refused.
  always_comb begin
    overlap = '0;
    for (int unsigned high = 1; high < NumRegions; high++) begin
      for (int unsigned low = 0; low < high; low++) begin
        if (slots_overlap(
                region_q[low].base_slot,
                region_q[low].cce_count,
                region_q[high].base_slot,
                region_q[high].cce_count
            )) begin
          overlap[high] = 1'b1;
        end
      end
    end
  end

  for (genvar region = 0; region < NumRegions; region++) begin : gen_region
    logic wr_this;
    logic wr_this_rings;
    logic force_write;

    assign wr_this = wr_valid_i && wr_block && (wr_region == region);
    assign wr_this_rings = wr_valid_i && wr_rings && (wr_rings_region == region);
    assign force_write = wr_this && (wr_offset == RegionRelease) && write_bits[0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        region_q[region]             <= '0;
        region_q[region].duration    <= 2'd1;
        region_q[region].bundle_size <= gsk_pkg::RegSize6;
        region_legal_q[region]       <= 1'b0;
        region_overlap_q[region]     <= 1'b0;
        ring_mask_q[region]          <= '0;
        force_q[region]              <= 1'b0;
        force_occasion_q[region]     <= '0;
      end else begin
        region_overlap_q[region] <= overlap[region];
        region_legal_q[region]   <= region_is_legal(region_q[region]) && !overlap[region];
        force_q[region]          <= force_write && (write_bits[15:8] == occasion_i[region]);
        force_occasion_q[region] <= occasion_i[region];

        if (wr_this && (wr_offset == RegionSlots)) begin
          if (wr_strb_i[0]) region_q[region].base_slot <= wr_data_i[7:0];
          if (wr_strb_i[2]) region_q[region].cce_count <= wr_data_i[23:16];
        end
        if (wr_this && (wr_offset == RegionMap)) begin
          if (wr_strb_i[0]) begin
            region_q[region].duration    <= wr_data_i[1:0];
            region_q[region].interleaved <= wr_data_i[4];
          end
          if (wr_strb_i[1]) begin
            region_q[region].bundle_size      <= gsk_pkg::gsk_reg_size_e'(wr_data_i[9:8]);
            region_q[region].interleaver_size <= gsk_pkg::gsk_reg_size_e'(wr_data_i[13:12]);
          end
          if (wr_strb_i[2]) region_q[region].shift_index[7:0] <= wr_data_i[23:16];
          if (wr_strb_i[3]) region_q[region].shift_index[8] <= wr_data_i[24];
        end
        if (wr_this_rings && wr_strb_i[0]) ring_mask_q[region] <= wr_data_i[NumRings-1:0];
      end
    end

    // A release or engine-reset advance taken at the edge of the FORCE write has already
    // moved the counter on, so the forced pulse is dropped to avoid releasing the next
    // occasion as well.
    assign force_release_o[region] = force_q[region]
        && (occasion_i[region] == force_occasion_q[region]);
  end

  assign region_cfg_o       = region_q;
  assign region_legal_o     = region_legal_q;
  assign region_overlap_o   = region_overlap_q;
  assign region_ring_mask_o = ring_mask_q;

  // READ MUX
  logic       rd_block;
  logic       rd_rings;
  logic [1:0] rd_region;
  logic [1:0] rd_rings_region;
  logic [3:0] rd_offset;

  assign rd_block        = (rd_addr_i[AddrW-1:6] == RegionBlockTag);
  assign rd_rings        = (rd_addr_i[AddrW-1:4] == RegionRingsTag);
  assign rd_region       = rd_addr_i[5:4];
  assign rd_rings_region = rd_addr_i[3:2];
  assign rd_offset       = rd_addr_i[3:0];

  always_comb begin
    rd_data_o = '0;
    rd_hit_o  = rd_block || rd_rings;
    if (rd_block) begin
      unique case (rd_offset)
        RegionSlots: begin
          rd_data_o = {8'h0, region_q[rd_region].cce_count, 8'h0, region_q[rd_region].base_slot};
        end
        RegionMap: begin
          rd_data_o = {
            7'h0,
            region_q[rd_region].shift_index,
            2'h0,
            region_q[rd_region].interleaver_size,
            2'h0,
            region_q[rd_region].bundle_size,
            3'h0,
            region_q[rd_region].interleaved,
            2'h0,
            region_q[rd_region].duration
          };
        end
        RegionOccasion: rd_data_o = 32'(occasion_i[rd_region]);
        default: rd_data_o = '0;
      endcase
    end else if (rd_rings) begin
      // OVERLAP reads the flag a cycle ahead of its flop, so it follows the slot fields from
      // the cycle after their write.
      rd_data_o = {23'h0, overlap[rd_rings_region], 6'h0, ring_mask_q[rd_rings_region]};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  region_zero_never_overlaps_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !region_overlap_q[0]);

  for (genvar region = 0; region < NumRegions; region++) begin : gen_region_assert
    overlap_is_illegal_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        region_overlap_q[region] |-> !region_legal_q[region]);

    force_matches_occasion_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) force_release_o[region] |-> $past(
        wr_valid_i && wr_block && (wr_region == region) && (wr_offset == RegionRelease)
        && (write_bits[15:8] == occasion_i[region])
    ));

    ring_mask_only_by_write_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        ring_mask_q[region]
    ) |-> $past(
        wr_valid_i && wr_rings && (wr_rings_region == region)
    ));
  end
`endif

endmodule
