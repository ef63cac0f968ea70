// Candidate buffer: LLR ingest in front of the SECDED-protected array.
module gsk_cand_buf #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type buf_req_t = gsk_pkg::gsk_buf_rd_req_t,
    parameter type buf_rsp_t = gsk_pkg::gsk_buf_rd_rsp_t,
    parameter int unsigned ScrubIntervalW = 16,
    parameter int unsigned CountW = 16,
    parameter int unsigned BeatCountW = 8,
    localparam int unsigned Slots = gsk_pkg::cfg_cce_slots(Cfg),
    localparam int unsigned AddrW = gsk_pkg::cfg_buf_addr_w(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,  // block reset of the stream port
    // LLR stream
    input logic s_axis_llr_tvalid_i,
    output logic s_axis_llr_tready_o,
    input logic [gsk_pkg::AxiDataW-1:0] s_axis_llr_tdata_i,
    input logic [gsk_pkg::AxiStrbW-1:0] s_axis_llr_tkeep_i,
    input logic s_axis_llr_tlast_i,
    input gsk_pkg::gsk_llr_user_t s_axis_llr_tuser_i,
    // regions and occasions
    input gsk_pkg::gsk_region_cfg_t region_cfg_i[gsk_pkg::NumRegions],
    input logic [gsk_pkg::NumRegions-1:0] region_legal_i,
    input logic [gsk_pkg::OccTagW-1:0] occasion_tag_i[gsk_pkg::NumRegions],
    input logic [gsk_pkg::NumRegions-1:0] occasion_step_i,
    output logic [Slots-1:0] slot_valid_o,
    // engine soft reset and hold status
    input logic freeze_i,
    input logic freeze_next_i,
    output gsk_pkg::gsk_stream_hold_e hold_reason_o,
    output gsk_pkg::gsk_llr_user_t hold_user_o,
    // rate-recovery reads
    input logic buf_req_valid_i,
    output logic buf_req_ready_o,
    input buf_req_t buf_req_i,
    output logic buf_rsp_valid_o,
    output buf_rsp_t buf_rsp_o,
    // maintenance
    input logic scrub_enable_i,
    input logic [ScrubIntervalW-1:0] scrub_interval_i,
    input logic ecc_inject_single_i,
    input logic ecc_inject_double_i,
    input logic [6:0] ecc_inject_bit_i,
    output logic ecc_inject_done_o,
    output logic ready_o,  // zero fill done
    // events and counters
    output logic corrected_o,
    output logic uncorrectable_o,
    output logic [AddrW-1:0] uncorrectable_addr_o,
    output logic scrub_wrap_o,
    output logic malformed_o,
    output logic [gsk_pkg::RegionW-1:0] malformed_region_o,
    output logic [gsk_pkg::CceW-1:0] malformed_cce_o,
    output logic [3:0] malformed_reason_o,
    output logic stale_o,
    output logic [gsk_pkg::RegionW-1:0] stale_region_o,
    output gsk_pkg::gsk_llr_user_t event_user_o,
    output logic [BeatCountW-1:0] event_beats_o,
    output logic [CountW-1:0] corrected_count_o,
    output logic [CountW-1:0] uncorrectable_count_o,
    output logic [CountW-1:0] malformed_count_o,
    output logic [CountW-1:0] stale_count_o
);

  import gsk_pkg::*;

  logic                fill_done;
  logic                wr_valid;
  logic                wr_ready;
  logic [   AddrW-1:0] wr_addr;
  logic [BufDataW-1:0] wr_data;
  logic                wr_commit;
  logic                commit_done;

  // STREAM FRONT END
  gsk_llr_ingest #(
      .Cfg       (Cfg),
      .BeatCountW(BeatCountW)
  ) u_ingest (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .port_rst_ni        (port_rst_ni),
      .s_axis_llr_tvalid_i(s_axis_llr_tvalid_i),
      .s_axis_llr_tready_o(s_axis_llr_tready_o),
      .s_axis_llr_tdata_i (s_axis_llr_tdata_i),
      .s_axis_llr_tkeep_i (s_axis_llr_tkeep_i),
      .s_axis_llr_tlast_i (s_axis_llr_tlast_i),
      .s_axis_llr_tuser_i (s_axis_llr_tuser_i),
      .region_cfg_i       (region_cfg_i),
      .region_legal_i     (region_legal_i),
      .occasion_tag_i     (occasion_tag_i),
      .occasion_step_i    (occasion_step_i),
      .slot_valid_o       (slot_valid_o),
      .freeze_i           (freeze_i),
      .freeze_next_i      (freeze_next_i),
      .hold_reason_o      (hold_reason_o),
      .hold_user_o        (hold_user_o),
      .fill_done_i        (fill_done),
      .wr_valid_o         (wr_valid),
      .wr_ready_i         (wr_ready),
      .wr_addr_o          (wr_addr),
      .wr_data_o          (wr_data),
      .wr_commit_o        (wr_commit),
      .commit_done_i      (commit_done),
      .malformed_o        (malformed_o),
      .malformed_region_o (malformed_region_o),
      .malformed_cce_o    (malformed_cce_o),
      .malformed_reason_o (malformed_reason_o),
      .stale_o            (stale_o),
      .stale_region_o     (stale_region_o),
      .event_user_o       (event_user_o),
      .event_beats_o      (event_beats_o)
  );

  // ARRAY
  gsk_cand_mem #(
      .Cfg           (Cfg),
      .buf_req_t     (buf_req_t),
      .buf_rsp_t     (buf_rsp_t),
      .ScrubIntervalW(ScrubIntervalW)
  ) u_mem (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .wr_valid_i          (wr_valid),
      .wr_ready_o          (wr_ready),
      .wr_addr_i           (wr_addr),
      .wr_data_i           (wr_data),
      .wr_commit_i         (wr_commit),
      .commit_done_o       (commit_done),
      .buf_req_valid_i     (buf_req_valid_i),
      .buf_req_ready_o     (buf_req_ready_o),
      .buf_req_i           (buf_req_i),
      .buf_rsp_valid_o     (buf_rsp_valid_o),
      .buf_rsp_o           (buf_rsp_o),
      .scrub_enable_i      (scrub_enable_i),
      .scrub_interval_i    (scrub_interval_i),
      .ecc_inject_single_i (ecc_inject_single_i),
      .ecc_inject_double_i (ecc_inject_double_i),
      .ecc_inject_bit_i    (ecc_inject_bit_i),
      .ecc_inject_done_o   (ecc_inject_done_o),
      .fill_done_o         (fill_done),
      .corrected_o         (corrected_o),
      .uncorrectable_o     (uncorrectable_o),
      .uncorrectable_addr_o(uncorrectable_addr_o),
      .scrub_wrap_o        (scrub_wrap_o)
  );

  assign ready_o = fill_done;

  // EVENT COUNTERS
  logic [3:0]             count_event;
  logic [3:0][CountW-1:0] count_q;

  assign count_event = {stale_o, malformed_o, uncorrectable_o, corrected_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < 4; i++) begin
        if (count_event[i] && (count_q[i] != '1)) count_q[i] <= count_q[i] + 1'b1;
      end
    end
  end

  assign corrected_count_o     = count_q[0];
  assign uncorrectable_count_o = count_q[1];
  assign malformed_count_o     = count_q[2];
  assign stale_count_o         = count_q[3];

endmodule
