// Round-robin arbiter with a one-hot grant and an explicit pointer advance.
module gsk_rr_arb #(
    parameter int unsigned NumReq = 2
) (
    input  logic              clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [NumReq-1:0] req_i,
    output logic [NumReq-1:0] gnt_o,
    input  logic              advance_i
);

  // Requests at or above the pointer win first, so the mask holds ones from the pointer up.
  logic [NumReq-1:0] mask_q;
  logic [NumReq-1:0] masked_req;
  logic [NumReq-1:0] masked_gnt;
  logic [NumReq-1:0] plain_gnt;
  logic [NumReq-1:0] next_mask;

  assign masked_req = req_i & mask_q;

  // FIRST SET BIT
  always_comb begin
    masked_gnt = '0;
    plain_gnt  = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (masked_req[i] && (masked_gnt == '0)) masked_gnt[i] = 1'b1;
      if (req_i[i] && (plain_gnt == '0)) plain_gnt[i] = 1'b1;
    end
  end

  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;

  // POINTER
  // The next mask covers every requester strictly above the granted one.
  always_comb begin
    next_mask = '0;
    for (int unsigned i = 1; i < NumReq; i++) begin
      next_mask[i] = next_mask[i-1] | gnt_o[i-1];
    end
    if (next_mask == '0) next_mask = '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (req_i != '0)) begin
      mask_q <= next_mask;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  grant_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  grant_subset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  grant_when_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0));
`endif

endmodule
