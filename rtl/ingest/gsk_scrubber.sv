// Scrub address walker with a programmable interval.
module gsk_scrubber #(
    parameter int unsigned Words = 2048,
    parameter int unsigned IntervalW = 16,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [IntervalW-1:0] interval_i,  // cycles between scrub reads, zero stops the walk
    output logic                 due_o,
    output logic [    AddrW-1:0] addr_o,
    input  logic                 issue_i,
    output logic                 wrap_o       // pulse when a pass over the array ends
);

  localparam logic [AddrW-1:0] LastAddr = AddrW'(Words - 1);

  logic [IntervalW-1:0] timer_q;
  logic                 due_q;
  logic [    AddrW-1:0] addr_q;

  assign due_o  = due_q;
  assign addr_o = addr_q;
  assign wrap_o = issue_i && (addr_q == LastAddr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      due_q   <= 1'b0;
      addr_q  <= '0;
    end else begin
      if (issue_i) begin
        due_q  <= 1'b0;
        addr_q <= (addr_q == LastAddr) ? '0 : addr_q + 1'b1;
      end

      if (interval_i == '0) begin
        timer_q <= '0;
      end else if (!due_q) begin
        if (timer_q + 1'b1 >= interval_i) begin
          timer_q <= '0;
          due_q   <= 1'b1;
        end else begin
          timer_q <= timer_q + 1'b1;
        end
      end
    end
  end

endmodule
