// Region occasion counters, kept on the block reset so an engine reset cannot lose a count.
module gsk_occasions
  import gsk_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NumRegions-1:0] release_i,  // scheduler release
    input logic [NumRegions-1:0] force_i,  // REGION_RELEASE.FORCE
    input logic advance_i,  // engine reset, every region
    output logic [NumRegions-1:0] step_o,
    output logic [OccW-1:0] occasion_o[NumRegions]
);

  logic [NumRegions-1:0] step;
  logic [      OccW-1:0] occasion_q[NumRegions];

  // Requests that meet in one cycle give one step.
  assign step = release_i | force_i | {NumRegions{advance_i}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occasion_q <= '{default: '0};
    end else begin
      for (int unsigned r = 0; r < NumRegions; r++) begin
        if (step[r]) occasion_q[r] <= occasion_q[r] + 1'b1;
      end
    end
  end

  assign step_o     = step;
  assign occasion_o = occasion_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The scheduler drops a release that meets a counter already moved by FORCE or the engine
  // reset, so no occasion is released twice.
  for (genvar r = 0; r < NumRegions; r++) begin : gen_asserts
    one_step_per_occasion_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) step[r] |=> !release_i[r]);
  end
`endif

endmodule
