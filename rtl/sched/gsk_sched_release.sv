// Occasion release: per-ring closing state and the release of each region.
module gsk_sched_release
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic isolate_i,

    // Regions
    input  logic [NumRegions-1:0][NumRings-1:0] ring_mask_i,
    input  logic [      OccW-1:0]               occasion_i    [NumRegions],
    output logic [NumRegions-1:0]               occ_changed_o,
    output logic [NumRegions-1:0]               release_o,
    output logic [NumRegions-1:0]               region_clear_o,

    // Rings
    input logic [NumRings-1:0] ring_abort_i,
    input logic [NumRings-1:0] abort_start_i, // first cycle of the abort, block reset

    // Jobs in the scheduler slots
    input logic [NumJobSlots-1:0]              job_valid_i,
    input logic [NumJobSlots-1:0][RegionW-1:0] job_region_i,
    input logic [NumJobSlots-1:0][   OccW-1:0] job_occasion_i,
    input logic [NumJobSlots-1:0]              job_resolved_i,
    input logic [NumJobSlots-1:0]              job_closing_i,   // closes its ring's part now

    // Accepted decode jobs still at the host, one per ring
    input logic [NumRings-1:0]              held_valid_i,
    input logic [NumRings-1:0][RegionW-1:0] held_region_i,
    input logic [NumRings-1:0][   OccW-1:0] held_occasion_i
);

  // OCCASION CHANGES
  logic [NumRegions-1:0] occ_changed;
  logic [      OccW-1:0] occ_prev_q  [NumRegions];

  for (genvar r = 0; r < NumRegions; r++) begin : gen_occ_change
    assign occ_changed[r] = (occ_prev_q[r] != occasion_i[r]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occ_prev_q[r] <= '0;
      end else begin
        occ_prev_q[r] <= occasion_i[r];
      end
    end
  end

  // CLOSING STATE
  logic [NumRegions-1:0][NumRings-1:0] job_closing;
  logic [NumRegions-1:0][NumRings-1:0] closing_set;
  logic [NumRegions-1:0][NumRings-1:0] closed_q;
  logic [NumRegions-1:0]               release_q;

  always_comb begin
    job_closing = '0;
    for (int unsigned j = 0; j < NumJobSlots; j++) begin
      if (job_closing_i[j]) job_closing[job_region_i[j]][j/JobsPerRing] = 1'b1;
    end
  end

  // An abort closes its ring's part once, at its start. The start pulse is kept on the block
  // reset, so an engine reset during the abort does not repeat it. A pulse that comes while
  // the engine is clamped is dropped like the releases.
  for (genvar r = 0; r < NumRegions; r++) begin : gen_closing_set
    assign closing_set[r] = job_closing[r] |
        (abort_start_i & ring_mask_i[r] & {NumRings{!isolate_i}});
  end

  // In the cycle of a release the counter still shows the old occasion, so bits set then
  // belong to it and are dropped. In the cycle after a step the counter shows the new one, so
  // bits set then are kept, and an abort that starts with the step closes the new occasion.
  // Nothing is carried into the next occasion.
  for (genvar r = 0; r < NumRegions; r++) begin : gen_closing
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        closed_q[r] <= '0;
      end else if (release_q[r] && !occ_changed[r]) begin
        closed_q[r] <= '0;
      end else if (occ_changed[r]) begin
        closed_q[r] <= closing_set[r];
      end else begin
        closed_q[r] <= closed_q[r] | closing_set[r];
      end
    end
  end

  // RELEASE
  // The closing bits lag a counter step by one cycle, so no release is decided in that cycle.
  // A region is released once per occasion: the block holds until the counter moves.
  logic [NumRegions-1:0] release_next;
  logic [NumRegions-1:0] release_block_q;

  for (genvar r = 0; r < NumRegions; r++) begin : gen_release
    logic peers_resolved;
    logic rings_closed;

    // A job that the host has accepted but not handed over counts as unresolved.
    always_comb begin
      peers_resolved = 1'b1;
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        if (held_valid_i[ring] && (held_region_i[ring] == RegionW'(r)) &&
            (held_occasion_i[ring] == occasion_i[r])) begin
          peers_resolved = 1'b0;
        end
      end
      for (int unsigned k = 0; k < NumJobSlots; k++) begin
        if (job_valid_i[k] && (job_region_i[k] == RegionW'(r)) &&
            (job_occasion_i[k] == occasion_i[r]) && !job_resolved_i[k]) begin
          peers_resolved = 1'b0;
        end
      end
    end

    assign rings_closed = (ring_mask_i[r] != '0) && ((closed_q[r] | ~ring_mask_i[r]) == '1);
    assign release_next[r] = rings_closed && peers_resolved && !release_block_q[r] &&
        !occ_changed[r] && !isolate_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q       <= '0;
      release_block_q <= '0;
    end else begin
      release_q       <= release_next;
      release_block_q <= (release_block_q | release_next) & ~occ_changed;
    end
  end

  // A release decided against an occasion that FORCE or the engine reset has just ended is
  // dropped, so the next occasion is not released with it.
  assign release_o      = release_q & ~occ_changed;
  assign region_clear_o = release_q | occ_changed;
  assign occ_changed_o  = occ_changed;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar r = 0; r < NumRegions; r++) begin : gen_asserts
    release_needs_mask_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) release_o[r] |-> $past(
        ring_mask_i[r]
    ) != '0);

    release_spacing_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_o[r] |=> !release_o[r] ##1 !release_o[r]);
  end

  // A region whose mask holds only aborting rings is released at most once per abort,
  // unless a job of the region closes a part again.
  logic [NumRegions-1:0] abort_only;
  logic [NumRegions-1:0] abort_released_q;

  for (genvar r = 0; r < NumRegions; r++) begin : gen_abort_bound
    assign abort_only[r] = (ring_mask_i[r] != '0) && ((ring_mask_i[r] & ~ring_abort_i) == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        abort_released_q[r] <= 1'b0;
      end else if (!abort_only[r] || (job_closing[r] != '0)) begin
        abort_released_q[r] <= 1'b0;
      end else if (release_o[r]) begin
        abort_released_q[r] <= 1'b1;
      end
    end

    abort_release_once_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_o[r] && abort_only[r] |-> !abort_released_q[r]);
  end

  no_release_while_isolated_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(isolate_i) |-> release_o == '0);
`endif

endmodule
