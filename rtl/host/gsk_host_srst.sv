// Engine soft reset sequencer: clamp, synchronized reset pulse, release, unclamp.
module gsk_host_srst (
    input  logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic start_i,
    output logic busy_o,
    output logic clamp_o,
    output logic advance_o,
    output logic engine_rst_no
);

  // Edges counted from the one that takes START, which is edge 0.
  localparam int unsigned CountW = 5;
  localparam logic [CountW-1:0] EdgeAssert = 5'd3;
  localparam logic [CountW-1:0] EdgeRequestOff = 5'd19;
  localparam logic [CountW-1:0] EdgeUnclamp = 5'd25;

  logic              busy_q;
  logic              clamp_q;
  logic              request_q;
  logic [CountW-1:0] count_q;
  logic              sync_rst_n;
  logic              synced_rst_n;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      clamp_q   <= 1'b0;
      request_q <= 1'b0;
      count_q   <= '0;
    end else if (start_i && !busy_q) begin
      busy_q  <= 1'b1;
      count_q <= '0;
    end else if (busy_q) begin
      count_q <= count_q + 1'b1;
      if (count_q == '0) clamp_q <= 1'b1;
      if (count_q == EdgeAssert - 1'b1) request_q <= 1'b1;
      if (count_q == EdgeRequestOff - 1'b1) request_q <= 1'b0;
      if (count_q == EdgeUnclamp - 1'b1) begin
        clamp_q <= 1'b0;
        busy_q  <= 1'b0;
      end
    end
  end

  // The request flop gates the synchronizer reset, so the engine reset asserts at once and
  // releases two edges after the request drops.
  assign sync_rst_n = rst_ni && !request_q;

  gsk_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(sync_rst_n),
      .rst_no(synced_rst_n)
  );

  // A request flop that powers up set holds the synchronizer reset low from time 0 with no
  // falling edge, which an edge-driven simulator does not take as a reset. The top reset is
  // therefore also applied after the synchronizer, so the engine reset is low whenever rst_ni is.
  assign engine_rst_no = synced_rst_n && rst_ni;

  // The occasion counters step on at edge 1 with the clamp, so their advance is given in the
  // cycle before it.
  assign busy_o    = busy_q;
  assign clamp_o   = clamp_q;
  assign advance_o = busy_q && (count_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  clamp_covers_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(engine_rst_no) |-> clamp_q);

  advance_before_clamp_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_o |=> $rose(clamp_q));

  request_inside_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_q |-> busy_q && clamp_q);
`endif

endmodule
