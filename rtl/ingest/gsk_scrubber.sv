// Scrub address walker paced by idle cycles of the array port.
module gsk_scrubber #(
    parameter int unsigned Words = 2048,
    parameter int unsigned IntervalW = 16,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 enable_i,
    input  logic [IntervalW-1:0] interval_i,  // idle cycles between scrub reads
    input  logic                 idle_i,      // the port is free in this cycle
    output logic                 due_o,
    output logic [    AddrW-1:0] addr_o,
    input  logic                 issue_i,
    output logic                 wrap_o       // pulse when a pass over the array ends
);

  localparam logic [AddrW-1:0] LastAddr = AddrW'(Words - 1);

  logic [IntervalW-1:0] idle_count_q;
  logic [IntervalW-1:0] interval_q;
  logic                 waited;
  logic [    AddrW-1:0] addr_q;

  // The interval register is copied into a flop, so no path runs from the register file to the
  // wrap pulse in one cycle. A new interval takes effect one cycle later.
  assign waited = (idle_count_q >= interval_q);
  assign due_o  = enable_i && waited;
  assign addr_o = addr_q;
  assign wrap_o = issue_i && (addr_q == LastAddr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= '0;
      interval_q   <= '0;
      addr_q       <= '0;
    end else begin
      interval_q <= interval_i;

      if (issue_i) begin
        addr_q <= (addr_q == LastAddr) ? '0 : addr_q + 1'b1;
      end

      // The count saturates at the interval, so it never wraps while the port is busy.
      if (!enable_i || issue_i) begin
        idle_count_q <= '0;
      end else if (idle_i && !waited) begin
        idle_count_q <= idle_count_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  issue_when_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> due_o && idle_i);
`endif

endmodule
