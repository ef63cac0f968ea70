// Codeword output stage, kept out of the engine reset so that it can close an open packet.
module gsk_enc_out #(
    parameter type cw_t = gsk_enc_pkg::gsk_cw_beat_t,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic isolate_i,

    // beats from the streamer
    input  logic              push_i,
    input  cw_t               beat_i,
    input  logic              close_i,  // drop the queued beats, close an open packet
    output logic [CountW-1:0] count_o,
    output logic              idle_o,

    // codeword stream
    output cw_t  cw_o,
    output logic cw_valid_o,
    input  logic cw_ready_i
);

  // QUEUE
  logic flush;
  logic queue_valid;
  logic queue_ready;
  cw_t queue_beat;
  logic [CountW-1:0] queue_count;

  assign flush = close_i || isolate_i;

  // Reads are issued against the count, so the queue's own ready is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  gsk_fifo #(
      .data_t(cw_t),
      .Depth (Depth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (push_i && !isolate_i),
      .in_ready_o (),
      .in_data_i  (beat_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_beat),
      .count_o    (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUT REGISTER
  // A packet is open from the load of its first beat to the load of its last one. On a close
  // the beat already valid goes out unchanged and one extra beat closes the packet.
  logic out_valid_q;
  cw_t out_beat_q;
  logic open_q;
  logic close_pending_q;
  logic [gsk_pkg::JobTagW-1:0] tag_q;
  logic load;
  cw_t close_beat;

  // The closing beat follows the valid beat in the next cycle, so the packet has no gap.

  assign load        = !out_valid_q || cw_ready_i;
  assign queue_ready = load && !close_pending_q && !flush;

  always_comb begin
    close_beat         = '0;
    close_beat.data    = '0;
    close_beat.keep    = 8'h01;
    close_beat.last    = 1'b1;
    close_beat.aborted = 1'b1;
    close_beat.tag     = tag_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q     <= 1'b0;
      out_beat_q      <= '0;
      open_q          <= 1'b0;
      close_pending_q <= 1'b0;
      tag_q           <= '0;
    end else begin
      if (flush && open_q) close_pending_q <= 1'b1;
      if (load) begin
        if (close_pending_q || (flush && open_q)) begin
          out_valid_q     <= 1'b1;
          out_beat_q      <= close_beat;
          open_q          <= 1'b0;
          close_pending_q <= 1'b0;
        end else if (queue_valid && !flush) begin
          out_valid_q <= 1'b1;
          out_beat_q  <= queue_beat;
          open_q      <= !queue_beat.last;
          tag_q       <= queue_beat.tag;
        end else begin
          out_valid_q <= 1'b0;
        end
      end
    end
  end

  assign cw_o       = out_beat_q;
  assign cw_valid_o = out_valid_q;
  assign count_o    = queue_count;
  assign idle_o     = !out_valid_q && (queue_count == '0) && !close_pending_q && !open_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  cw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cw_valid_o && !cw_ready_i |=> cw_valid_o && $stable(
      cw_o
  ));

  keep_contiguous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cw_valid_o |-> cw_o.keep != '0 && ((cw_o.keep + 1'b1) & cw_o.keep) == '0);

  full_beats_inside_packet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cw_valid_o && !cw_o.last |-> cw_o.keep == '1);

  no_push_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && !isolate_i && !flush |-> queue_count < CountW'(Depth));

  no_push_while_closing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !isolate_i |-> !close_pending_q);
`endif

endmodule
