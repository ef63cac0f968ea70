// Walks the set bits of a loaded mask in increasing order, one a cycle.
module gsk_plan_scan #(
    parameter int unsigned Width  = 1024,
    parameter int unsigned GroupW = 16,
    parameter int unsigned IndexW = $clog2(Width)
) (
    input  logic              clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              load_i,
    input  logic [ Width-1:0] mask_i,
    output logic              valid_o,
    input  logic              ready_i,
    output logic [IndexW-1:0] index_o,
    output logic              last_o,
    output logic              busy_o
);

  localparam int unsigned NumGroups = Width / GroupW;
  localparam int unsigned GroupIdxW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned BitIdxW = $clog2(GroupW);

  logic [NumGroups-1:0][GroupW-1:0] mask_q;
  logic [GroupIdxW-1:0] group_q;
  logic [GroupW-1:0] bits_q;
  logic started_q;
  logic active_q;

  // NEXT GROUP
  logic [NumGroups-1:0] group_pending;
  logic next_found;
  logic [GroupIdxW-1:0] next_group;

  always_comb begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      group_pending[group] = (|mask_q[group]) && (!started_q || GroupIdxW'(group) > group_q);
    end
  end

  gsk_lowest_one #(
      .Width (NumGroups),
      .IndexW(GroupIdxW)
  ) u_next_group (
      .bits_i (group_pending),
      .found_o(next_found),
      .index_o(next_group)
  );

  // CURRENT GROUP
  logic bit_found;
  logic [BitIdxW-1:0] bit_index;
  logic [GroupW-1:0] bits_left;
  logic take;

  gsk_lowest_one #(
      .Width (GroupW),
      .IndexW(BitIdxW)
  ) u_bit (
      .bits_i (bits_q),
      .found_o(bit_found),
      .index_o(bit_index)
  );

  assign bits_left = bits_q & ~(GroupW'(1) << bit_index);
  assign valid_o = active_q && bit_found;
  assign index_o = IndexW'({group_q, bit_index});
  assign last_o = (bits_left == '0) && !next_found;
  assign take = valid_o && ready_i;
  assign busy_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      bits_q <= '0;
      started_q <= 1'b0;
      active_q <= 1'b0;
    end else if (load_i) begin
      bits_q <= '0;
      started_q <= 1'b0;
      active_q <= 1'b1;
    end else if (active_q && (!bit_found || (take && bits_left == '0))) begin
      if (next_found) begin
        group_q <= next_group;
        bits_q <= mask_q[next_group];
        started_q <= 1'b1;
      end else begin
        bits_q   <= '0;
        active_q <= 1'b0;
      end
    end else if (take) begin
      bits_q <= bits_left;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) mask_q <= mask_i;
  end

`ifndef SYNTHESIS
  initial assert (Width % GroupW == 0 && GroupW > 1);
  valid_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i && !load_i |=> valid_o);
  load_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !active_q);
`endif

endmodule
