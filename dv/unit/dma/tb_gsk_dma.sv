// DMA testbench wrapper with flat client and AXI ports.
module tb_gsk_dma (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          c0_rd_cmd_valid,
    output logic                          c0_rd_cmd_ready,
    input  logic [ gsk_pkg::AxiAddrW-1:0] c0_rd_cmd_addr,
    input  logic [gsk_pkg::DmaBeatsW-1:0] c0_rd_cmd_beats,
    input  logic [  gsk_pkg::DmaTagW-1:0] c0_rd_cmd_tag,
    output logic                          c0_rd_data_valid,
    input  logic                          c0_rd_data_ready,
    output logic [ gsk_pkg::AxiDataW-1:0] c0_rd_data_data,
    output logic [  gsk_pkg::DmaTagW-1:0] c0_rd_data_tag,
    output logic                          c0_rd_data_last,
    output logic                          c0_rd_data_error,
    input  logic                          c0_wr_cmd_valid,
    output logic                          c0_wr_cmd_ready,
    input  logic [ gsk_pkg::AxiAddrW-1:0] c0_wr_cmd_addr,
    input  logic [gsk_pkg::DmaBeatsW-1:0] c0_wr_cmd_beats,
    input  logic [  gsk_pkg::DmaTagW-1:0] c0_wr_cmd_tag,
    input  logic                          c0_wr_data_valid,
    output logic                          c0_wr_data_ready,
    input  logic [ gsk_pkg::AxiDataW-1:0] c0_wr_data_data,
    input  logic [ gsk_pkg::AxiStrbW-1:0] c0_wr_data_strb,
    input  logic                          c0_wr_data_last,
    output logic                          c0_wr_rsp_valid,
    input  logic                          c0_wr_rsp_ready,
    output logic [  gsk_pkg::DmaTagW-1:0] c0_wr_rsp_tag,
    output logic                          c0_wr_rsp_error,
    input  logic                          c0_orphan,
    input  logic                          c1_rd_cmd_valid,
    output logic                          c1_rd_cmd_ready,
    input  logic [ gsk_pkg::AxiAddrW-1:0] c1_rd_cmd_addr,
    input  logic [gsk_pkg::DmaBeatsW-1:0] c1_rd_cmd_beats,
    input  logic [  gsk_pkg::DmaTagW-1:0] c1_rd_cmd_tag,
    output logic                          c1_rd_data_valid,
    input  logic                          c1_rd_data_ready,
    output logic [ gsk_pkg::AxiDataW-1:0] c1_rd_data_data,
    output logic [  gsk_pkg::DmaTagW-1:0] c1_rd_data_tag,
    output logic                          c1_rd_data_last,
    output logic                          c1_rd_data_error,
    input  logic                          c1_wr_cmd_valid,
    output logic                          c1_wr_cmd_ready,
    input  logic [ gsk_pkg::AxiAddrW-1:0] c1_wr_cmd_addr,
    input  logic [gsk_pkg::DmaBeatsW-1:0] c1_wr_cmd_beats,
    input  logic [  gsk_pkg::DmaTagW-1:0] c1_wr_cmd_tag,
    input  logic                          c1_wr_data_valid,
    output logic                          c1_wr_data_ready,
    input  logic [ gsk_pkg::AxiDataW-1:0] c1_wr_data_data,
    input  logic [ gsk_pkg::AxiStrbW-1:0] c1_wr_data_strb,
    input  logic                          c1_wr_data_last,
    output logic                          c1_wr_rsp_valid,
    input  logic                          c1_wr_rsp_ready,
    output logic [  gsk_pkg::DmaTagW-1:0] c1_wr_rsp_tag,
    output logic                          c1_wr_rsp_error,
    input  logic                          c1_orphan,
    output logic [   gsk_pkg::AxiIdW-1:0] m_axi_awid,
    output logic [ gsk_pkg::AxiAddrW-1:0] m_axi_awaddr,
    output logic [                   7:0] m_axi_awlen,
    output logic [                   2:0] m_axi_awsize,
    output logic [                   1:0] m_axi_awburst,
    output logic [                   3:0] m_axi_awcache,
    output logic [                   2:0] m_axi_awprot,
    output logic                          m_axi_awvalid,
    input  logic                          m_axi_awready,
    output logic [ gsk_pkg::AxiDataW-1:0] m_axi_wdata,
    output logic [ gsk_pkg::AxiStrbW-1:0] m_axi_wstrb,
    output logic                          m_axi_wlast,
    output logic                          m_axi_wvalid,
    input  logic                          m_axi_wready,
    input  logic [   gsk_pkg::AxiIdW-1:0] m_axi_bid,
    input  logic [                   1:0] m_axi_bresp,
    input  logic                          m_axi_bvalid,
    output logic                          m_axi_bready,
    output logic [   gsk_pkg::AxiIdW-1:0] m_axi_arid,
    output logic [ gsk_pkg::AxiAddrW-1:0] m_axi_araddr,
    output logic [                   7:0] m_axi_arlen,
    output logic [                   2:0] m_axi_arsize,
    output logic [                   1:0] m_axi_arburst,
    output logic [                   3:0] m_axi_arcache,
    output logic [                   2:0] m_axi_arprot,
    output logic                          m_axi_arvalid,
    input  logic                          m_axi_arready,
    input  logic [   gsk_pkg::AxiIdW-1:0] m_axi_rid,
    input  logic [ gsk_pkg::AxiDataW-1:0] m_axi_rdata,
    input  logic [                   1:0] m_axi_rresp,
    input  logic                          m_axi_rlast,
    input  logic                          m_axi_rvalid,
    output logic                          m_axi_rready
);

  // Hold the design in reset until rst_ni has been driven low once, because the input's value
  // at time zero is random like every other state.
  logic                  reset_seen = 1'b0;
  logic                  dut_rst_n;

  always @(negedge rst_ni) reset_seen <= 1'b1;

  assign dut_rst_n = rst_ni && reset_seen;

  gsk_pkg::gsk_dma_req_t dma_req [gsk_pkg::NumDmaClients];
  gsk_pkg::gsk_dma_rsp_t dma_rsp [gsk_pkg::NumDmaClients];
  gsk_pkg::gsk_axi_req_t axi_req;
  gsk_pkg::gsk_axi_rsp_t axi_rsp;

  gsk_dma u_dma (
      .clk_i    (clk_i),
      .rst_ni   (dut_rst_n),
      .dma_req_i(dma_req),
      .dma_rsp_o(dma_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  assign dma_req[0].rd_cmd = '{addr: c0_rd_cmd_addr, beats: c0_rd_cmd_beats, tag: c0_rd_cmd_tag};
  assign dma_req[0].rd_cmd_valid = c0_rd_cmd_valid;
  assign dma_req[0].rd_data_ready = c0_rd_data_ready;
  assign dma_req[0].wr_cmd = '{addr: c0_wr_cmd_addr, beats: c0_wr_cmd_beats, tag: c0_wr_cmd_tag};
  assign dma_req[0].wr_cmd_valid = c0_wr_cmd_valid;
  assign dma_req[0].wr_data = '{
          data: c0_wr_data_data,
          strb: c0_wr_data_strb,
          last: c0_wr_data_last
      };
  assign dma_req[0].wr_data_valid = c0_wr_data_valid;
  assign dma_req[0].wr_rsp_ready = c0_wr_rsp_ready;
  assign dma_req[0].orphan = c0_orphan;
  assign c0_rd_cmd_ready = dma_rsp[0].rd_cmd_ready;
  assign c0_rd_data_valid = dma_rsp[0].rd_data_valid;
  assign c0_rd_data_data = dma_rsp[0].rd_data.data;
  assign c0_rd_data_tag = dma_rsp[0].rd_data.tag;
  assign c0_rd_data_last = dma_rsp[0].rd_data.last;
  assign c0_rd_data_error = dma_rsp[0].rd_data.error;
  assign c0_wr_cmd_ready = dma_rsp[0].wr_cmd_ready;
  assign c0_wr_data_ready = dma_rsp[0].wr_data_ready;
  assign c0_wr_rsp_valid = dma_rsp[0].wr_rsp_valid;
  assign c0_wr_rsp_tag = dma_rsp[0].wr_rsp.tag;
  assign c0_wr_rsp_error = dma_rsp[0].wr_rsp.error;


  assign dma_req[1].rd_cmd = '{addr: c1_rd_cmd_addr, beats: c1_rd_cmd_beats, tag: c1_rd_cmd_tag};
  assign dma_req[1].rd_cmd_valid = c1_rd_cmd_valid;
  assign dma_req[1].rd_data_ready = c1_rd_data_ready;
  assign dma_req[1].wr_cmd = '{addr: c1_wr_cmd_addr, beats: c1_wr_cmd_beats, tag: c1_wr_cmd_tag};
  assign dma_req[1].wr_cmd_valid = c1_wr_cmd_valid;
  assign dma_req[1].wr_data = '{
          data: c1_wr_data_data,
          strb: c1_wr_data_strb,
          last: c1_wr_data_last
      };
  assign dma_req[1].wr_data_valid = c1_wr_data_valid;
  assign dma_req[1].wr_rsp_ready = c1_wr_rsp_ready;
  assign dma_req[1].orphan = c1_orphan;
  assign c1_rd_cmd_ready = dma_rsp[1].rd_cmd_ready;
  assign c1_rd_data_valid = dma_rsp[1].rd_data_valid;
  assign c1_rd_data_data = dma_rsp[1].rd_data.data;
  assign c1_rd_data_tag = dma_rsp[1].rd_data.tag;
  assign c1_rd_data_last = dma_rsp[1].rd_data.last;
  assign c1_rd_data_error = dma_rsp[1].rd_data.error;
  assign c1_wr_cmd_ready = dma_rsp[1].wr_cmd_ready;
  assign c1_wr_data_ready = dma_rsp[1].wr_data_ready;
  assign c1_wr_rsp_valid = dma_rsp[1].wr_rsp_valid;
  assign c1_wr_rsp_tag = dma_rsp[1].wr_rsp.tag;
  assign c1_wr_rsp_error = dma_rsp[1].wr_rsp.error;

  assign m_axi_awid = axi_req.aw.id;
  assign m_axi_awaddr = axi_req.aw.addr;
  assign m_axi_awlen = axi_req.aw.len;
  assign m_axi_awsize = axi_req.aw.size;
  assign m_axi_awburst = axi_req.aw.burst;
  assign m_axi_awcache = axi_req.aw.cache;
  assign m_axi_awprot = axi_req.aw.prot;
  assign m_axi_awvalid = axi_req.aw_valid;
  assign axi_rsp.aw_ready = m_axi_awready;
  assign m_axi_wdata = axi_req.w.data;
  assign m_axi_wstrb = axi_req.w.strb;
  assign m_axi_wlast = axi_req.w.last;
  assign m_axi_wvalid = axi_req.w_valid;
  assign axi_rsp.w_ready = m_axi_wready;
  assign axi_rsp.b.id = m_axi_bid;
  assign axi_rsp.b.resp = m_axi_bresp;
  assign axi_rsp.b_valid = m_axi_bvalid;
  assign m_axi_bready = axi_req.b_ready;
  assign m_axi_arid = axi_req.ar.id;
  assign m_axi_araddr = axi_req.ar.addr;
  assign m_axi_arlen = axi_req.ar.len;
  assign m_axi_arsize = axi_req.ar.size;
  assign m_axi_arburst = axi_req.ar.burst;
  assign m_axi_arcache = axi_req.ar.cache;
  assign m_axi_arprot = axi_req.ar.prot;
  assign m_axi_arvalid = axi_req.ar_valid;
  assign axi_rsp.ar_ready = m_axi_arready;
  assign axi_rsp.r.id = m_axi_rid;
  assign axi_rsp.r.data = m_axi_rdata;
  assign axi_rsp.r.resp = m_axi_rresp;
  assign axi_rsp.r.last = m_axi_rlast;
  assign axi_rsp.r_valid = m_axi_rvalid;
  assign m_axi_rready = axi_req.r_ready;

endmodule
