// Register slice with a registered ready and full throughput.
module gsk_skid #(
    parameter type data_t = logic
) (
    input  logic  clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  // STATE
  // The ready flop resets low, so nothing is taken while the slice is in reset.
  logic  main_valid_q;
  logic  skid_valid_q;
  logic  ready_q;
  logic  main_valid_d;
  logic  skid_valid_d;
  data_t main_data_q;
  data_t skid_data_q;
  logic  push;
  logic  pop;

  assign in_ready_o = ready_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o = main_data_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = main_valid_q && out_ready_i;

  always_comb begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;
    if (pop || !main_valid_q) begin
      main_valid_d = skid_valid_q || push;
      skid_valid_d = 1'b0;
    end else if (push) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
      ready_q      <= !skid_valid_d;
    end
  end

  // Data registers carry no reset.
  always_ff @(posedge clk_i) begin
    if (pop || !main_valid_q) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end else if (push) begin
      skid_data_q <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  ready_matches_skid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> ready_q == !skid_valid_q);

  skid_implies_main_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> main_valid_q);

  out_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
