// Rate recovery with its request, candidate-buffer port and channel writes as flat fields.
module tb_gsk_rate_recovery
  import gsk_pkg::*;
#(
    localparam int unsigned RowLlrs = cfg_chan_row_llrs(GskCfgBuild),
    localparam int unsigned RowW    = $clog2(cfg_chan_rows(GskCfgBuild))
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       req_valid_i,
    output logic                       req_ready_o,
    input  logic [           CceW-1:0] req_base_slot_i,
    input  logic [           CceW-1:0] req_cce_count_i,
    input  logic [                1:0] req_duration_i,
    input  logic                       req_interleaved_i,
    input  logic [                1:0] req_bundle_size_i,
    input  logic [                1:0] req_interleaver_size_i,
    input  logic [                8:0] req_shift_index_i,
    input  logic [           CceW-1:0] req_start_cce_i,
    input  logic [            AlW-1:0] req_al_log2_i,
    input  logic [          DecEW-1:0] req_e_i,
    input  logic [         NLog2W-1:0] req_n_log2_i,
    input  logic [                1:0] req_mode_i,
    input  logic [       MaxCores-1:0] req_core_i,
    input  logic                       req_slot_i,
    output logic                       buf_req_valid_o,
    input  logic                       buf_req_ready_i,
    output logic [               10:0] buf_req_addr_o,
    input  logic                       buf_rsp_valid_i,
    input  logic [       BufDataW-1:0] buf_rsp_data_i,
    input  logic                       buf_rsp_uncorrectable_i,
    output logic [       MaxCores-1:0] chan_wr_valid_o,
    output logic                       chan_wr_slot_o,
    output logic [           RowW-1:0] chan_wr_row_o,
    output logic [RowLlrs*RecLlrW-1:0] chan_wr_data_o,
    output logic                       done_valid_o,
    output logic                       done_llr_error_o,
    output logic [         ScaleW-1:0] done_scale_o
);

  gsk_rr_req_t req;
  gsk_buf_rd_req_t buf_req;
  gsk_buf_rd_rsp_t buf_rsp;
  gsk_rr_rsp_t done;

  always_comb begin
    req = '0;
    req.region.base_slot = req_base_slot_i;
    req.region.cce_count = req_cce_count_i;
    req.region.duration = req_duration_i;
    req.region.interleaved = req_interleaved_i;
    req.region.bundle_size = gsk_reg_size_e'(req_bundle_size_i);
    req.region.interleaver_size = gsk_reg_size_e'(req_interleaver_size_i);
    req.region.shift_index = req_shift_index_i;
    req.start_cce = req_start_cce_i;
    req.al_log2 = req_al_log2_i;
    req.e = req_e_i;
    req.n_log2 = req_n_log2_i;
    req.mode = gsk_rm_mode_e'(req_mode_i);
    req.core = req_core_i;
    req.slot = req_slot_i;
    buf_rsp.data = buf_rsp_data_i;
    buf_rsp.uncorrectable = buf_rsp_uncorrectable_i;
  end

  gsk_rate_recovery #(
      .Cfg(GskCfgBuild)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .req_valid_i,
      .req_ready_o,
      .req_i(req),
      .buf_req_valid_o,
      .buf_req_ready_i,
      .buf_req_o(buf_req),
      .buf_rsp_valid_i,
      .buf_rsp_i(buf_rsp),
      .chan_wr_valid_o,
      .chan_wr_slot_o,
      .chan_wr_row_o,
      .chan_wr_data_o,
      .done_valid_o,
      .done_o(done)
  );

  assign buf_req_addr_o   = buf_req.addr;
  assign done_llr_error_o = done.llr_error;
  assign done_scale_o     = done.scale;

endmodule
