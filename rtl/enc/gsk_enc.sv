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
    input  dma_rsp_t dma_rsp_i,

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

  // The coding pipeline is not connected yet: every output stays idle.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk_i, rst_ni, engine_rst_ni, isolate_i, job_i, job_valid_i, ring_abort_i,
                    dma_rsp_i, done_ready_i, log_ready_i, cw_ready_i};
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_ready_o  = 1'b0;
  assign dma_req_o    = '0;
  assign done_o       = '0;
  assign done_valid_o = 1'b0;
  assign log_o        = '0;
  assign log_valid_o  = 1'b0;
  assign cw_o         = '0;
  assign cw_valid_o   = 1'b0;

endmodule
