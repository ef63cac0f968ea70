// Encoder testbench wrapper with flat job, completion, log, AXI and stream ports.
module tb_gsk_enc #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgBuild
) (
    input logic clk_i,
    input logic rst_ni,
    input logic engine_rst_ni,
    input logic isolate_i,

    // job, descriptor fields
    input  logic                         job_valid_i,
    output logic                         job_ready_o,
    input  logic                         job_ring_i,
    input  logic [    gsk_pkg::SeqW-1:0] job_seq_i,
    input  logic [ gsk_pkg::JobTagW-1:0] job_tag_i,
    input  logic                         job_loopback_i,
    input  logic                         job_bit_interleave_i,
    input  logic [   gsk_pkg::EncAW-1:0] job_a_i,
    input  logic [   gsk_pkg::EncEW-1:0] job_e_i,
    input  logic [   gsk_pkg::RntiW-1:0] job_rnti_i,
    input  logic [gsk_pkg::AxiAddrW-1:0] job_payload_addr_i,
    input  logic [                  1:0] ring_abort_i,

    // fields the host derives, for the test to compare with its model
    output logic [   gsk_pkg::EncAW:0] job_k_o,
    output logic [                1:0] job_n_pc_o,
    output logic [gsk_pkg::NLog2W-1:0] job_n_log2_o,
    output logic [                1:0] job_mode_o,

    // completion
    output logic                     done_valid_o,
    input  logic                     done_ready_i,
    output logic                     done_ring_o,
    output logic [gsk_pkg::SeqW-1:0] done_seq_o,
    output logic [              7:0] done_status_o,
    output logic [             15:0] done_cycles_o,

    // error log
    output logic                     log_valid_o,
    input  logic                     log_ready_i,
    output logic [              7:0] log_code_o,
    output logic                     log_seq_valid_o,
    output logic                     log_ring_o,
    output logic [gsk_pkg::SeqW-1:0] log_seq_o,
    output logic [             31:0] log_info_o,

    // codeword stream
    output logic [  gsk_pkg::CwDataW-1:0] m_axis_cw_tdata,
    output logic [gsk_pkg::CwDataW/8-1:0] m_axis_cw_tkeep,
    output logic                          m_axis_cw_tlast,
    output logic [  gsk_pkg::CwUserW-1:0] m_axis_cw_tuser,
    output logic                          m_axis_cw_tvalid,
    input  logic                          m_axis_cw_tready,

    // AXI4 manager of the DMA engine, reads only
    output logic [  gsk_pkg::AxiIdW-1:0] m_axi_awid,
    output logic [gsk_pkg::AxiAddrW-1:0] m_axi_awaddr,
    output logic [                  7:0] m_axi_awlen,
    output logic [                  2:0] m_axi_awsize,
    output logic [                  1:0] m_axi_awburst,
    output logic                         m_axi_awlock,
    output logic [                  3:0] m_axi_awcache,
    output logic [                  2:0] m_axi_awprot,
    output logic                         m_axi_awvalid,
    input  logic                         m_axi_awready,
    output logic [gsk_pkg::AxiDataW-1:0] m_axi_wdata,
    output logic [gsk_pkg::AxiStrbW-1:0] m_axi_wstrb,
    output logic                         m_axi_wlast,
    output logic                         m_axi_wvalid,
    input  logic                         m_axi_wready,
    input  logic [  gsk_pkg::AxiIdW-1:0] m_axi_bid,
    input  logic [                  1:0] m_axi_bresp,
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready,
    output logic [  gsk_pkg::AxiIdW-1:0] m_axi_arid,
    output logic [gsk_pkg::AxiAddrW-1:0] m_axi_araddr,
    output logic [                  7:0] m_axi_arlen,
    output logic [                  2:0] m_axi_arsize,
    output logic [                  1:0] m_axi_arburst,
    output logic                         m_axi_arlock,
    output logic [                  3:0] m_axi_arcache,
    output logic [                  2:0] m_axi_arprot,
    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready,
    input  logic [  gsk_pkg::AxiIdW-1:0] m_axi_rid,
    input  logic [gsk_pkg::AxiDataW-1:0] m_axi_rdata,
    input  logic [                  1:0] m_axi_rresp,
    input  logic                         m_axi_rlast,
    input  logic                         m_axi_rvalid,
    output logic                         m_axi_rready
);

  import gsk_pkg::*;

  // RESETS
  // Hold the units in reset until rst_ni has been driven low once, because the inputs start
  // from random values and the assertions would otherwise sample them before any reset.
  logic reset_seen = 1'b0;
  logic block_rst_n;
  logic unit_engine_rst_n;

  always @(negedge rst_ni) reset_seen <= 1'b1;

  assign block_rst_n       = rst_ni && reset_seen;
  assign unit_engine_rst_n = engine_rst_ni && reset_seen;

  localparam int unsigned ACrc6Max = 19;
  localparam int unsigned Crc6Len = 6;
  localparam int unsigned Crc11Len = 11;
  localparam int unsigned PcBitsCrc6 = 3;
  localparam int unsigned NMaxDownlink = 9;
  localparam int unsigned NMaxUplink = 10;

  // JOB
  // The host derives K, n_PC, N and the rate-matching mode. They are derived here the same
  // way, so a test drives descriptor fields only.
  gsk_host_pkg::gsk_enc_job_t job;
  logic [EncAW:0] k;
  logic [1:0] n_pc;
  logic [NLog2W-1:0] n_log2;

  always_comb begin
    n_pc = '0;
    if (job_loopback_i) begin
      k = (EncAW + 1)'(job_a_i) + (EncAW + 1)'(DciCrcLen);
    end else if (job_a_i <= EncAW'(ACrc6Max)) begin
      k    = (EncAW + 1)'(job_a_i) + (EncAW + 1)'(Crc6Len);
      n_pc = 2'(PcBitsCrc6);
    end else begin
      k = (EncAW + 1)'(job_a_i) + (EncAW + 1)'(Crc11Len);
    end
    n_log2 = polar_n_log2(k[KW+1:0], job_e_i,
                          job_loopback_i ? NLog2W'(NMaxDownlink) : NLog2W'(NMaxUplink));

    job = '0;
    job.ring = job_ring_i;
    job.seq = job_seq_i;
    job.tag = job_tag_i;
    job.loopback = job_loopback_i;
    job.bit_interleave = job_bit_interleave_i;
    job.a = job_a_i;
    job.k = k;
    job.n_pc = n_pc;
    job.e = job_e_i;
    job.n_log2 = n_log2;
    job.mode = polar_rm_mode(k[KW+1:0], job_e_i, n_log2);
    job.rnti = job_rnti_i;
    job.payload_addr = job_payload_addr_i;
  end

  assign job_k_o      = job.k;
  assign job_n_pc_o   = job.n_pc;
  assign job_n_log2_o = job.n_log2;
  assign job_mode_o   = job.mode;

  // ENCODER
  gsk_dma_req_t                 dma_req   [NumDmaClients];
  gsk_dma_rsp_t                 dma_rsp   [NumDmaClients];
  gsk_enc_pkg::gsk_enc_done_t   done;
  gsk_host_pkg::gsk_log_event_t log_event;
  gsk_enc_pkg::gsk_cw_beat_t    beat;

  gsk_enc #(
      .Cfg(Cfg)
  ) u_enc (
      .clk_i        (clk_i),
      .rst_ni       (block_rst_n),
      .engine_rst_ni(unit_engine_rst_n),
      .isolate_i    (isolate_i),
      .job_i        (job),
      .job_valid_i  (job_valid_i),
      .job_ready_o  (job_ready_o),
      .ring_abort_i (ring_abort_i),
      .dma_req_o    (dma_req[DmaClientEncoder]),
      .dma_rsp_i    (dma_rsp[DmaClientEncoder]),
      .done_o       (done),
      .done_valid_o (done_valid_o),
      .done_ready_i (done_ready_i),
      .log_o        (log_event),
      .log_valid_o  (log_valid_o),
      .log_ready_i  (log_ready_i),
      .cw_o         (beat),
      .cw_valid_o   (m_axis_cw_tvalid),
      .cw_ready_i   (m_axis_cw_tready)
  );

  assign done_ring_o     = done.ring;
  assign done_seq_o      = done.seq;
  assign done_status_o   = done.status;
  assign done_cycles_o   = done.cycles;

  assign log_code_o      = log_event.code;
  assign log_seq_valid_o = log_event.seq_valid;
  assign log_ring_o      = log_event.ring;
  assign log_seq_o       = log_event.seq;
  assign log_info_o      = log_event.info;

  assign m_axis_cw_tdata = beat.data;
  assign m_axis_cw_tkeep = beat.keep;
  assign m_axis_cw_tlast = beat.last;
  assign m_axis_cw_tuser = {beat.aborted, beat.tag};

  // DMA ENGINE
  // The host client of the engine stays idle.
  gsk_axi_req_t axi_req;
  gsk_axi_rsp_t axi_rsp;

  assign dma_req[DmaClientHost] = '0;

  gsk_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk_i    (clk_i),
      .rst_ni   (block_rst_n),
      .dma_req_i(dma_req),
      .dma_rsp_o(dma_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  assign m_axi_awid       = axi_req.aw.id;
  assign m_axi_awaddr     = axi_req.aw.addr;
  assign m_axi_awlen      = axi_req.aw.len;
  assign m_axi_awsize     = axi_req.aw.size;
  assign m_axi_awburst    = axi_req.aw.burst;
  assign m_axi_awlock     = 1'b0;
  assign m_axi_awcache    = axi_req.aw.cache;
  assign m_axi_awprot     = axi_req.aw.prot;
  assign m_axi_awvalid    = axi_req.aw_valid;
  assign m_axi_wdata      = axi_req.w.data;
  assign m_axi_wstrb      = axi_req.w.strb;
  assign m_axi_wlast      = axi_req.w.last;
  assign m_axi_wvalid     = axi_req.w_valid;
  assign m_axi_bready     = axi_req.b_ready;
  assign m_axi_arid       = axi_req.ar.id;
  assign m_axi_araddr     = axi_req.ar.addr;
  assign m_axi_arlen      = axi_req.ar.len;
  assign m_axi_arsize     = axi_req.ar.size;
  assign m_axi_arburst    = axi_req.ar.burst;
  assign m_axi_arlock     = 1'b0;
  assign m_axi_arcache    = axi_req.ar.cache;
  assign m_axi_arprot     = axi_req.ar.prot;
  assign m_axi_arvalid    = axi_req.ar_valid;
  assign m_axi_rready     = axi_req.r_ready;

  assign axi_rsp.aw_ready = m_axi_awready;
  assign axi_rsp.w_ready  = m_axi_wready;
  assign axi_rsp.b.id     = m_axi_bid;
  assign axi_rsp.b.resp   = m_axi_bresp;
  assign axi_rsp.b_valid  = m_axi_bvalid;
  assign axi_rsp.ar_ready = m_axi_arready;
  assign axi_rsp.r.id     = m_axi_rid;
  assign axi_rsp.r.data   = m_axi_rdata;
  assign axi_rsp.r.resp   = m_axi_rresp;
  assign axi_rsp.r.last   = m_axi_rlast;
  assign axi_rsp.r_valid  = m_axi_rvalid;

endmodule
