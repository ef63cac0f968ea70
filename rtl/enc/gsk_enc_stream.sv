// Streams each packet from its output buffer half and completes its job.
module gsk_enc_stream #(
    parameter type job_t = gsk_host_pkg::gsk_enc_job_t,
    parameter type done_t = gsk_enc_pkg::gsk_enc_done_t,
    parameter type cw_t = gsk_enc_pkg::gsk_cw_beat_t,
    parameter int unsigned Depth = 4,
    localparam int unsigned NumRings = 2,
    localparam int unsigned StampW = 32,
    localparam int unsigned StatusW = gsk_enc_pkg::StatusW,
    localparam int unsigned WordW = gsk_pkg::CwDataW,
    localparam int unsigned HalfWords = gsk_pkg::MaxEncE / WordW,
    localparam int unsigned BufAddrW = $clog2(2 * HalfWords),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [StampW-1:0] now_i,
    input logic [NumRings-1:0] ring_abort_i,

    // packets from the rate matcher
    input  logic               pkt_valid_i,
    output logic               pkt_ready_o,
    // Only the fields that name and size the packet are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t               pkt_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [StatusW-1:0] pkt_status_i,
    input  logic [ StampW-1:0] pkt_start_i,
    input  logic               pkt_half_i,
    output logic               release_o,
    output logic               release_half_o,

    // output buffer reads
    output logic                rd_en_o,
    output logic [BufAddrW-1:0] rd_addr_o,
    input  logic [   WordW-1:0] rd_data_i,

    // output stage
    output logic              push_o,
    output cw_t               beat_o,
    output logic              close_o,
    input  logic [CountW-1:0] count_i,
    input  logic              idle_i,

    // completion
    output done_t done_o,
    output logic  done_valid_o,
    input  logic  done_ready_i
);

  import gsk_pkg::*;

  localparam int unsigned WordCountW = $clog2(HalfWords + 1);
  localparam int unsigned KeepW = WordW / 8;
  localparam int unsigned WordLog2 = $clog2(WordW);

  typedef enum logic [2:0] {
    StIdle,
    StRead,
    StWait,
    StClose,
    StDone
  } state_e;

  state_e                  state_q;
  logic                    ring_q;
  logic   [      SeqW-1:0] seq_q;
  logic   [   JobTagW-1:0] tag_q;
  logic   [     EncEW-1:0] e_q;
  logic   [   StatusW-1:0] status_q;
  logic   [    StampW-1:0] start_q;
  logic                    half_q;
  logic                    has_packet_q;
  logic   [WordCountW-1:0] word_q;
  logic   [WordCountW-1:0] words;
  logic                    in_flight_q;
  logic                    aborting;
  logic                    last_read;

  // A packet starts only once the output stage has sent or closed the one before.
  assign pkt_ready_o = (state_q == StIdle) && !done_valid_o && idle_i;
  assign words = WordCountW'((32'(e_q) + WordW - 1) / WordW);
  assign aborting    = ring_abort_i[ring_q] && has_packet_q
      && ((state_q == StRead) || (state_q == StWait));

  // READS
  // Reads are issued only while the queue has room for them and the one in flight.
  assign rd_en_o = (state_q == StRead) && !aborting && (32'(count_i) + 32'(in_flight_q) < Depth);
  assign rd_addr_o = {half_q, word_q[BufAddrW-2:0]};
  assign last_read = rd_en_o && (word_q == words - 1'b1);

  logic [WordCountW-1:0] beat_word_q;
  logic [KeepW-1:0] last_keep;

  always_comb begin
    logic [WordLog2-1:0] tail_bits;
    tail_bits = e_q[WordLog2-1:0];
    last_keep = '1;
    if (tail_bits != '0) last_keep = ~(KeepW'('1) << ((tail_bits + 7) >> 3));
  end

  assign push_o = in_flight_q;
  always_comb begin
    beat_o         = '0;
    beat_o.data    = rd_data_i;
    beat_o.last    = beat_word_q == words - 1'b1;
    beat_o.keep    = beat_o.last ? last_keep : '1;
    beat_o.aborted = 1'b0;
    beat_o.tag     = tag_q;
  end

  // SEQUENCE
  logic [StampW-1:0] elapsed;

  assign elapsed = now_i - start_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      ring_q       <= 1'b0;
      seq_q        <= '0;
      tag_q        <= '0;
      e_q          <= '0;
      status_q     <= '0;
      start_q      <= '0;
      half_q       <= 1'b0;
      has_packet_q <= 1'b0;
      word_q       <= '0;
      beat_word_q  <= '0;
      in_flight_q  <= 1'b0;
    end else begin
      in_flight_q <= rd_en_o;
      if (rd_en_o) begin
        word_q      <= word_q + 1'b1;
        beat_word_q <= word_q;
      end

      unique case (state_q)
        StIdle: begin
          if (pkt_valid_i && pkt_ready_o) begin
            ring_q       <= pkt_job_i.ring;
            seq_q        <= pkt_job_i.seq;
            tag_q        <= pkt_job_i.tag;
            e_q          <= pkt_job_i.e;
            status_q     <= pkt_status_i;
            start_q      <= pkt_start_i;
            half_q       <= pkt_half_i;
            has_packet_q <= pkt_status_i == gsk_host_pkg::StOk;
            word_q       <= '0;
            state_q      <= (pkt_status_i == gsk_host_pkg::StOk) ? StRead : StDone;
          end
        end
        StRead: begin
          if (aborting) state_q <= StClose;
          else if (last_read) state_q <= StWait;
        end
        StWait: begin
          if (aborting) state_q <= StClose;
          else if (!in_flight_q && idle_i) state_q <= StDone;
        end
        StClose: begin
          if (!in_flight_q && idle_i) state_q <= StDone;
        end
        default: begin
          state_q <= StIdle;
        end
      endcase

      if (aborting) status_q <= gsk_host_pkg::ErrJobAborted;
    end
  end

  // The queue is flushed once the read in flight has landed.
  assign close_o        = (state_q == StClose) && !in_flight_q && !idle_i;

  assign release_o      = (state_q == StDone) && has_packet_q;
  assign release_half_o = half_q;

  // COMPLETION
  logic  done_valid_q;
  done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else if (state_q == StDone) begin
      done_valid_q <= 1'b1;
      done_q.ring <= ring_q;
      done_q.seq <= seq_q;
      done_q.status <= status_q;
      done_q.cycles <= (elapsed > StampW'({gsk_enc_pkg::CyclesW{1'b1}})) ? '1 : gsk_enc_pkg::CyclesW'(elapsed);
    end else if (done_ready_i) begin
      done_valid_q <= 1'b0;
    end
  end

  assign done_o       = done_q;
  assign done_valid_o = done_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  done_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));

  no_read_past_packet_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_o |-> word_q < words);

  one_packet_in_stage_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkt_valid_i && pkt_ready_o && pkt_status_i == gsk_host_pkg::StOk |-> idle_i);
`endif

endmodule
