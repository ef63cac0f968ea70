// Two-beat register slice at the LLR stream port, with a ready flop that can be closed.
module gsk_llr_slice #(
    parameter type data_t = logic
) (
    input  logic  clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic  open_i,       // ready may be high in the next cycle
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  // STATE
  logic  head_valid_q;
  logic  spare_valid_q;
  logic  ready_q;
  logic  head_valid_d;
  logic  spare_valid_d;
  data_t head_data_q;
  data_t spare_data_q;
  logic  push;
  logic  pop;

  assign in_ready_o = ready_q;
  assign out_valid_o = head_valid_q;
  assign out_data_o = head_data_q;

  assign push = in_valid_i && ready_q;
  assign pop = head_valid_q && out_ready_i;

  always_comb begin
    head_valid_d  = head_valid_q;
    spare_valid_d = spare_valid_q;
    if (pop || !head_valid_q) begin
      head_valid_d  = spare_valid_q || push;
      spare_valid_d = 1'b0;
    end else if (push) begin
      spare_valid_d = 1'b1;
    end
  end

  // The ready flop looks only at the spare entry and at open_i, so no port input reaches it
  // through the head's decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      head_valid_q  <= head_valid_d;
      spare_valid_q <= spare_valid_d;
      ready_q       <= !spare_valid_d && open_i;
    end
  end

  // Data registers carry no reset.
  always_ff @(posedge clk_i) begin
    if (pop || !head_valid_q) begin
      head_data_q <= spare_valid_q ? spare_data_q : in_data_i;
    end else if (push) begin
      spare_data_q <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !spare_valid_q);

  spare_implies_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> head_valid_q);

  closed_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_i |=> !ready_q);

  head_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
