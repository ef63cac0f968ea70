// First-in first-out queue in flops with a synchronous flush.
module gsk_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic               clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               flush_i,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  data_t              in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output data_t              out_data_o,
    output logic  [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  // STORAGE
  data_t              storage_q   [Depth];
  logic  [  PtrW-1:0] write_ptr_q;
  logic  [  PtrW-1:0] read_ptr_q;
  logic  [CountW-1:0] count_q;
  logic               push;
  logic               pop;

  // The ready term resets low, so nothing is taken while the queue is in reset.
  logic               alive_q;

  assign in_ready_o  = (count_q != FullCount) && alive_q;
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = storage_q[read_ptr_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (push && !flush_i) storage_q[write_ptr_q] <= in_data_i;
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q     <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      alive_q     <= 1'b1;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      alive_q <= 1'b1;
      if (push) write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (Depth >= 1);

  // The count width may leave no room above Depth.
  if ((2 ** CountW) - 1 > Depth) begin : gen_count_check
    count_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);
  end

  no_push_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < FullCount);

  no_pop_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);

  out_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
