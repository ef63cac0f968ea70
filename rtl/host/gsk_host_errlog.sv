// Error log: events from several units, taken in fixed priority into a small queue.
module gsk_host_errlog #(
    parameter int unsigned NumSources = gsk_host_pkg::NumLogSources,
    parameter logic [NumSources-1:0][gsk_host_pkg::LogSourceW-1:0] SourceIds =
        gsk_host_pkg::LogSourceIds,
    parameter int unsigned Depth = gsk_host_pkg::LogDepth,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                                          clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  gsk_host_pkg::gsk_log_event_t [NumSources-1:0] event_i,
    input  logic                         [NumSources-1:0] event_valid_i,
    output logic                         [NumSources-1:0] event_ready_o,
    output gsk_host_pkg::gsk_log_entry_t                  head_o,
    output logic                         [    CountW-1:0] count_o,
    output logic                                          overflow_o,
    input  logic                                          pop_i,
    input  logic                                          overflow_clear_i
);

  import gsk_host_pkg::*;

  // SOURCE SELECT
  // Inputs are in increasing SOURCE order, so lower source numbers win.
  logic           [NumSources-1:0] grant;
  gsk_log_entry_t                  chosen;
  logic                            chosen_valid;

  always_comb begin
    grant        = '0;
    chosen       = '0;
    chosen_valid = 1'b0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (event_valid_i[source] && !chosen_valid) begin
        grant[source]    = 1'b1;
        chosen_valid     = 1'b1;
        chosen.code      = event_i[source].code;
        chosen.source    = SourceIds[source];
        chosen.seq_valid = event_i[source].seq_valid;
        chosen.ring      = event_i[source].ring;
        chosen.seq       = event_i[source].seq;
        chosen.info      = event_i[source].info;
      end
    end
  end

  // A full log still takes the event, so no unit stalls on it, and marks the loss.
  assign event_ready_o = grant;

  // QUEUE
  logic           fifo_ready;
  logic           fifo_valid;
  gsk_log_entry_t fifo_head;
  logic           overflow_q;

  gsk_fifo #(
      .data_t(gsk_log_entry_t),
      .Depth (Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (chosen_valid),
      .in_ready_o (fifo_ready),
      .in_data_i  (chosen),
      .out_valid_o(fifo_valid),
      .out_ready_i(pop_i),
      .out_data_o (fifo_head),
      .count_o    (count_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (chosen_valid && !fifo_ready) begin
      overflow_q <= 1'b1;
    end else if (overflow_clear_i) begin
      overflow_q <= 1'b0;
    end
  end

  assign head_o     = fifo_valid ? fifo_head : '0;
  assign overflow_o = overflow_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));

  grant_follows_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (event_valid_i != '0) |-> (grant != '0));

  drop_sets_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chosen_valid && !fifo_ready |=> overflow_q);
`endif

endmodule
