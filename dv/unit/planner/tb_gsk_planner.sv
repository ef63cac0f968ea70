// Planner with its request and slot writes as flat fields.
module tb_gsk_planner
  import gsk_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_valid_i,
    output logic                 req_ready_o,
    input  logic [ MaxCores-1:0] req_core_i,
    input  logic                 req_slot_i,
    input  logic [   NLog2W-1:0] req_n_log2_i,
    input  logic [       KW-1:0] req_k_i,
    input  logic [       AW-1:0] req_a_i,
    input  logic [    DecEW-1:0] req_e_i,
    input  logic [          1:0] req_mode_i,
    output logic [ MaxCores-1:0] wr_valid_o,
    output logic                 wr_slot_o,
    output logic [          1:0] wr_sel_o,
    output logic [NodeAddrW-1:0] wr_addr_o,
    output logic [   NLog2W-1:0] hdr_n_log2_o,
    output logic [       KW-1:0] hdr_k_o,
    output logic [       AW-1:0] hdr_a_o,
    output logic [  NodeAddrW:0] hdr_num_nodes_o,
    output logic [DciCrcLen-1:0] hdr_crc_init_o,
    output logic [          2:0] node_kind_o,
    output logic                 node_rep_crc_o,
    output logic [   NLog2W-1:0] node_size_log2_o,
    output logic [  NIndexW-2:0] node_leaf_o,
    output logic [       KW-1:0] node_info_o,
    output logic                 node_last_o,
    output logic                 info_is_crc_o,
    output logic [       AW-1:0] info_index_o,
    output logic [DciCrcLen-1:0] info_row_o,
    output logic                 done_valid_o,
    output logic                 error_o
);

  gsk_plan_req_t req;
  gsk_plan_wr_t  wr;

  always_comb begin
    req        = '0;
    req.core   = req_core_i;
    req.slot   = req_slot_i;
    req.n_log2 = req_n_log2_i;
    req.k      = req_k_i;
    req.a      = req_a_i;
    req.e      = req_e_i;
    req.mode   = gsk_rm_mode_e'(req_mode_i);
  end

  gsk_planner #(
      .Cfg(GskCfgBuild)
  ) u_dut (
      .clk_i,
      .rst_ni,
      .req_valid_i,
      .req_ready_o,
      .req_i          (req),
      .plan_wr_valid_o(wr_valid_o),
      .plan_wr_o      (wr),
      .done_valid_o,
      .error_o
  );

  assign wr_slot_o        = wr.slot;
  assign wr_sel_o         = wr.sel;
  assign wr_addr_o        = wr.addr;
  assign hdr_n_log2_o     = wr.header.n_log2;
  assign hdr_k_o          = wr.header.k;
  assign hdr_a_o          = wr.header.a;
  assign hdr_num_nodes_o  = wr.header.num_nodes;
  assign hdr_crc_init_o   = wr.header.crc_init;
  assign node_kind_o      = wr.node.kind;
  assign node_rep_crc_o   = wr.node.rep_crc;
  assign node_size_log2_o = wr.node.size_log2;
  assign node_leaf_o      = wr.node.leaf;
  assign node_info_o      = wr.node.info;
  assign node_last_o      = wr.node.last;
  assign info_is_crc_o    = wr.info.is_crc;
  assign info_index_o     = wr.info.index;
  assign info_row_o       = wr.info.row;

endmodule
