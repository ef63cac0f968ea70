// Host log events merged onto one error-log input, record-write errors ahead of read errors.
module gsk_host_logmerge (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // job-record write errors, from a flop in the tracker
    input  gsk_host_pkg::gsk_log_event_t record_event_i,
    input  logic                         record_valid_i,
    output logic                         record_ready_o,

    // read errors, one cycle each from the fetch
    input gsk_host_pkg::gsk_log_event_t read_event_i,
    input logic                         read_valid_i,

    // error log
    output gsk_host_pkg::gsk_log_event_t event_o,
    output logic                         valid_o,
    input  logic                         ready_i
);

  import gsk_host_pkg::*;

  // READ ERROR HOLD
  gsk_log_event_t read_q;
  logic           read_valid_q;
  logic           read_taken;

  assign read_taken = read_valid_q && !record_valid_i && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_q       <= '0;
    end else if (read_valid_i) begin
      read_valid_q <= 1'b1;
      read_q       <= read_event_i;
    end else if (read_taken) begin
      read_valid_q <= 1'b0;
    end
  end

  // OFFER
  assign valid_o        = record_valid_i || read_valid_q;
  assign event_o        = record_valid_i ? record_event_i : read_q;
  assign record_ready_o = ready_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reads end at least four cycles apart and the log takes SOURCE 0 at once, so a held read
  // error has always left before the next one arrives.
  read_not_overwritten_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i |-> !read_valid_q || read_taken);

  offer_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i |=> valid_o);

  record_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i |-> event_o == record_event_i);
`endif

endmodule
