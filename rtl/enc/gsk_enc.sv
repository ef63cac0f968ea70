// Polar encoder and rate matcher for uplink control and downlink loopback.
module gsk_enc #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type job_t = gsk_host_pkg::gsk_enc_job_t,
    parameter type done_t = gsk_enc_pkg::gsk_enc_done_t,
    parameter type log_t = gsk_host_pkg::gsk_log_event_t,
    parameter type dma_req_t = gsk_pkg::gsk_dma_req_t,
    parameter type dma_rsp_t = gsk_pkg::gsk_dma_rsp_t,
    parameter type cw_t = gsk_enc_pkg::gsk_cw_beat_t,
    localparam int unsigned NumRings = 2
) (
    input logic clk_i,
    input logic rst_ni,         // block reset, output stage
    input logic engine_rst_ni,  // engine reset, everything else
    input logic isolate_i,      // engine soft reset in progress

    // jobs
    input  job_t                job_i,
    input  logic                job_valid_i,
    output logic                job_ready_o,
    input  logic [NumRings-1:0] ring_abort_i,

    // payload reads
    output dma_req_t dma_req_o,
    // The write side of the client is never used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rsp_t dma_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // completions and log
    output done_t done_o,
    output logic  done_valid_o,
    input  logic  done_ready_i,
    output log_t  log_o,
    output logic  log_valid_o,
    input  logic  log_ready_i,

    // codeword stream
    output cw_t  cw_o,
    output logic cw_valid_o,
    input  logic cw_ready_i
);

  import gsk_pkg::*;

  localparam int unsigned NMax = cfg_n_max(Cfg);
  localparam int unsigned StampW = 32;
  localparam int unsigned StatusW = gsk_enc_pkg::StatusW;
  localparam int unsigned WordW = CwDataW;
  localparam int unsigned BufWords = 2 * MaxEncE / WordW;
  localparam int unsigned BufAddrW = $clog2(BufWords);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  // CYCLE STAMPS
  logic [StampW-1:0] now_q;

  always_ff @(posedge clk_i or negedge engine_rst_ni) begin
    if (!engine_rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // FRONT END
  logic               coded_valid;
  logic               coded_ready;
  job_t               coded_job;
  logic [StatusW-1:0] coded_status;
  logic [ StampW-1:0] coded_start;
  logic [   NMax-1:0] coded_x;
  logic               front_orphan;

  gsk_enc_front #(
      .Cfg  (Cfg),
      .job_t(job_t),
      .log_t(log_t)
  ) u_front (
      .clk_i          (clk_i),
      .rst_ni         (engine_rst_ni),
      .now_i          (now_q),
      .job_i          (job_i),
      .job_valid_i    (job_valid_i),
      .job_ready_o    (job_ready_o),
      .ring_abort_i   (ring_abort_i),
      .rd_cmd_o       (dma_req_o.rd_cmd),
      .rd_cmd_valid_o (dma_req_o.rd_cmd_valid),
      .rd_cmd_ready_i (dma_rsp_i.rd_cmd_ready),
      .rd_data_i      (dma_rsp_i.rd_data),
      .rd_data_valid_i(dma_rsp_i.rd_data_valid),
      .rd_data_ready_o(dma_req_o.rd_data_ready),
      .orphan_o       (front_orphan),
      .log_o          (log_o),
      .log_valid_o    (log_valid_o),
      .log_ready_i    (log_ready_i),
      .out_valid_o    (coded_valid),
      .out_ready_i    (coded_ready),
      .out_job_o      (coded_job),
      .out_status_o   (coded_status),
      .out_start_o    (coded_start),
      .out_x_o        (coded_x)
  );

  // Reads of a client in reset are orphaned for the whole engine reset sequence.
  assign dma_req_o.orphan        = front_orphan || isolate_i;

  // The encoder never writes.
  assign dma_req_o.wr_cmd        = '0;
  assign dma_req_o.wr_cmd_valid  = 1'b0;
  assign dma_req_o.wr_data       = '0;
  assign dma_req_o.wr_data_valid = 1'b0;
  assign dma_req_o.wr_rsp_ready  = 1'b1;

  // RATE MATCHER
  logic                wr_en;
  logic [BufAddrW-1:0] wr_addr;
  logic [   WordW-1:0] wr_data;
  logic                pkt_valid;
  logic                pkt_ready;
  job_t                pkt_job;
  logic [ StatusW-1:0] pkt_status;
  logic [  StampW-1:0] pkt_start;
  logic                pkt_half;
  logic                release_valid;
  logic                release_half;

  gsk_enc_rm #(
      .Cfg  (Cfg),
      .job_t(job_t)
  ) u_rm (
      .clk_i         (clk_i),
      .rst_ni        (engine_rst_ni),
      .ring_abort_i  (ring_abort_i),
      .in_valid_i    (coded_valid),
      .in_ready_o    (coded_ready),
      .in_job_i      (coded_job),
      .in_status_i   (coded_status),
      .in_start_i    (coded_start),
      .in_x_i        (coded_x),
      .wr_en_o       (wr_en),
      .wr_addr_o     (wr_addr),
      .wr_data_o     (wr_data),
      .pkt_valid_o   (pkt_valid),
      .pkt_ready_i   (pkt_ready),
      .pkt_job_o     (pkt_job),
      .pkt_status_o  (pkt_status),
      .pkt_start_o   (pkt_start),
      .pkt_half_o    (pkt_half),
      .release_i     (release_valid),
      .release_half_i(release_half)
  );

  // OUTPUT BUFFER
  // Two halves of MaxEncE bits: the rate matcher fills one while the other streams.
  logic                rd_en;
  logic [BufAddrW-1:0] rd_addr;
  logic [   WordW-1:0] rd_data;

  gsk_ram_1r1w #(
      .Words(BufWords),
      .Width(WordW)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (engine_rst_ni),
      .we_i   (wr_en),
      .waddr_i(wr_addr),
      .wdata_i(wr_data),
      .re_i   (rd_en),
      .raddr_i(rd_addr),
      .rdata_o(rd_data)
  );

  // STREAMER
  logic                   push;
  cw_t                    push_beat;
  logic                   close;
  logic [QueueCountW-1:0] queue_count;
  logic                   out_idle;

  gsk_enc_stream #(
      .job_t (job_t),
      .done_t(done_t),
      .cw_t  (cw_t),
      .Depth (QueueDepth)
  ) u_stream (
      .clk_i         (clk_i),
      .rst_ni        (engine_rst_ni),
      .now_i         (now_q),
      .ring_abort_i  (ring_abort_i),
      .pkt_valid_i   (pkt_valid),
      .pkt_ready_o   (pkt_ready),
      .pkt_job_i     (pkt_job),
      .pkt_status_i  (pkt_status),
      .pkt_start_i   (pkt_start),
      .pkt_half_i    (pkt_half),
      .release_o     (release_valid),
      .release_half_o(release_half),
      .rd_en_o       (rd_en),
      .rd_addr_o     (rd_addr),
      .rd_data_i     (rd_data),
      .push_o        (push),
      .beat_o        (push_beat),
      .close_o       (close),
      .count_i       (queue_count),
      .idle_i        (out_idle),
      .done_o        (done_o),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i)
  );

  // OUTPUT STAGE
  gsk_enc_out #(
      .cw_t (cw_t),
      .Depth(QueueDepth)
  ) u_out (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .isolate_i (isolate_i),
      .push_i    (push),
      .beat_i    (push_beat),
      .close_i   (close),
      .count_o   (queue_count),
      .idle_o    (out_idle),
      .cw_o      (cw_o),
      .cw_valid_o(cw_valid_o),
      .cw_ready_i(cw_ready_i)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Packet length: every packet ends after ceil(E/64) beats or with the abort flag.
  logic [EncEW-1:0] beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beats_q <= '0;
    else if (cw_valid_o && cw_ready_i) beats_q <= cw_o.last ? '0 : beats_q + 1'b1;
  end

  // Beats are counted from the output register, which holds one packet at a time.
  logic [EncEW-1:0] words;

  assign words = EncEW'(u_stream.words);

  packet_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || isolate_i)
      cw_valid_o && cw_ready_i && cw_o.last && !cw_o.aborted |=> $past(
      beats_q
  ) + 1'b1 == $past(
      words
  ));

  abort_beat_shape_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cw_valid_o && cw_o.aborted |-> cw_o.last && cw_o.keep == (CwDataW / 8)'(1) && cw_o.data == '0);

  packet_within_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cw_valid_o && cw_ready_i |=> 32'(beats_q) <= MaxEncE / WordW);

  dma_read_only_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dma_req_o.wr_cmd_valid && !dma_req_o.wr_data_valid);
`endif

endmodule
