// Candidate-buffer testbench wrapper with flat ports for the build selected by GSK_BUILD_SMALL.
module tb_gsk_cand_buf
  import gsk_pkg::*;
#(
    localparam gsk_cfg_t Cfg = GskCfgBuild,
    localparam int unsigned Slots = cfg_cce_slots(Cfg),
    localparam int unsigned AddrW = cfg_buf_addr_w(Cfg)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            engine_rst_ni,
    input  logic                            s_axis_llr_tvalid,
    output logic                            s_axis_llr_tready,
    input  logic [  AxiDataW-1:0]           s_axis_llr_tdata,
    input  logic [  AxiStrbW-1:0]           s_axis_llr_tkeep,
    input  logic                            s_axis_llr_tlast,
    input  logic [  LlrUserW-1:0]           s_axis_llr_tuser,
    input  logic [NumRegions-1:0][CceW-1:0] region_base_i,
    input  logic [NumRegions-1:0][CceW-1:0] region_count_i,
    input  logic [NumRegions-1:0]           region_legal_i,
    input  logic [NumRegions-1:0]           release_i,
    input  logic [NumRegions-1:0]           force_release_i,
    input  logic                            occasion_advance_i,
    input  logic                            clamp_i,
    output logic [     Slots-1:0]           slot_valid_o,
    output logic [           2:0]           hold_reason_o,
    output logic [  LlrUserW-1:0]           hold_user_o,
    output logic [NumRegions-1:0][OccW-1:0] occasion_o,
    input  logic                            buf_req_valid_i,
    output logic                            buf_req_ready_o,
    input  logic [          10:0]           buf_req_addr_i,
    output logic                            buf_rsp_valid_o,
    output logic [  BufDataW-1:0]           buf_rsp_data_o,
    output logic                            buf_rsp_uncorrectable_o,
    input  logic                            scrub_enable_i,
    input  logic [          15:0]           scrub_interval_i,
    input  logic                            ecc_inject_single_i,
    input  logic                            ecc_inject_double_i,
    input  logic [           6:0]           ecc_inject_bit_i,
    output logic                            ecc_inject_done_o,
    output logic                            ready_o,
    output logic                            corrected_o,
    output logic                            uncorrectable_o,
    output logic [     AddrW-1:0]           uncorrectable_addr_o,
    output logic                            scrub_wrap_o,
    output logic                            malformed_o,
    output logic [   RegionW-1:0]           malformed_region_o,
    output logic [      CceW-1:0]           malformed_cce_o,
    output logic [           3:0]           malformed_reason_o,
    output logic                            stale_o,
    output logic [   RegionW-1:0]           stale_region_o,
    output logic [  LlrUserW-1:0]           event_user_o,
    output logic [           7:0]           event_beats_o,
    output logic [          15:0]           corrected_count_o,
    output logic [          15:0]           uncorrectable_count_o,
    output logic [          15:0]           malformed_count_o,
    output logic [          15:0]           stale_count_o
);

  gsk_region_cfg_t region_cfg[NumRegions];
  logic [OccW-1:0] occasion[NumRegions];
  logic [OccTagW-1:0] occasion_tag[NumRegions];
  logic [NumRegions-1:0] occasion_step;
  gsk_buf_rd_req_t buf_req;
  gsk_buf_rd_rsp_t buf_rsp;
  gsk_llr_user_t event_user;
  gsk_stream_hold_e hold_reason;
  gsk_llr_user_t hold_user;

  for (genvar r = 0; r < NumRegions; r++) begin : gen_region
    always_comb begin
      region_cfg[r]           = '0;
      region_cfg[r].base_slot = region_base_i[r];
      region_cfg[r].cce_count = region_count_i[r];
    end
    assign occasion_o[r]   = occasion[r];
    assign occasion_tag[r] = occasion[r][OccTagW-1:0];
  end

  assign buf_req.addr = buf_req_addr_i;
  assign buf_rsp_data_o = buf_rsp.data;
  assign buf_rsp_uncorrectable_o = buf_rsp.uncorrectable;
  assign event_user_o = event_user;
  assign hold_reason_o = hold_reason;
  assign hold_user_o = hold_user;

  // The counters and the port slice sit on the block reset, as at the top level, and the rest
  // of the buffer also on the engine reset.
  gsk_occasions u_occasions (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .release_i (release_i),
      .force_i   (force_release_i),
      .advance_i (occasion_advance_i),
      .step_o    (occasion_step),
      .occasion_o(occasion)
  );

  gsk_cand_buf #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni && engine_rst_ni),
      .port_rst_ni          (rst_ni),
      .s_axis_llr_tvalid_i  (s_axis_llr_tvalid),
      .s_axis_llr_tready_o  (s_axis_llr_tready),
      .s_axis_llr_tdata_i   (s_axis_llr_tdata),
      .s_axis_llr_tkeep_i   (s_axis_llr_tkeep),
      .s_axis_llr_tlast_i   (s_axis_llr_tlast),
      .s_axis_llr_tuser_i   (s_axis_llr_tuser),
      .region_cfg_i         (region_cfg),
      .region_legal_i       (region_legal_i),
      .occasion_tag_i       (occasion_tag),
      .occasion_step_i      (occasion_step),
      .slot_valid_o         (slot_valid_o),
      .freeze_i             (clamp_i),
      .freeze_next_i        (occasion_advance_i),
      .hold_reason_o        (hold_reason),
      .hold_user_o          (hold_user),
      .buf_req_valid_i      (buf_req_valid_i),
      .buf_req_ready_o      (buf_req_ready_o),
      .buf_req_i            (buf_req),
      .buf_rsp_valid_o      (buf_rsp_valid_o),
      .buf_rsp_o            (buf_rsp),
      .scrub_enable_i       (scrub_enable_i),
      .scrub_interval_i     (scrub_interval_i),
      .ecc_inject_single_i  (ecc_inject_single_i),
      .ecc_inject_double_i  (ecc_inject_double_i),
      .ecc_inject_bit_i     (ecc_inject_bit_i),
      .ecc_inject_done_o    (ecc_inject_done_o),
      .ready_o              (ready_o),
      .corrected_o          (corrected_o),
      .uncorrectable_o      (uncorrectable_o),
      .uncorrectable_addr_o (uncorrectable_addr_o),
      .scrub_wrap_o         (scrub_wrap_o),
      .malformed_o          (malformed_o),
      .malformed_region_o   (malformed_region_o),
      .malformed_cce_o      (malformed_cce_o),
      .malformed_reason_o   (malformed_reason_o),
      .stale_o              (stale_o),
      .stale_region_o       (stale_region_o),
      .event_user_o         (event_user),
      .event_beats_o        (event_beats_o),
      .corrected_count_o    (corrected_count_o),
      .uncorrectable_count_o(uncorrectable_count_o),
      .malformed_count_o    (malformed_count_o),
      .stale_count_o        (stale_count_o)
  );

endmodule
