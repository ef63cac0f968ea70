// DMA engine: one AXI4 manager shared by the DMA clients.
module gsk_dma #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type axi_req_t = gsk_pkg::gsk_axi_req_t,
    parameter type axi_rsp_t = gsk_pkg::gsk_axi_rsp_t,
    parameter type dma_req_t = gsk_pkg::gsk_dma_req_t,
    parameter type dma_rsp_t = gsk_pkg::gsk_dma_rsp_t,
    parameter int unsigned NumClients = gsk_pkg::NumDmaClients
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  dma_req_t dma_req_i[NumClients],
    output dma_rsp_t dma_rsp_o[NumClients],
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i
);

  dma_rsp_t rd_rsp[NumClients];
  dma_rsp_t wr_rsp[NumClients];
  // Only the AR and R fields of the read side are used.
  /* verilator lint_off UNUSEDSIGNAL */
  axi_req_t rd_axi_req;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_req_t wr_axi_req;

  // READ SIDE
  gsk_dma_rd #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .dma_req_t (dma_req_t),
      .dma_rsp_t (dma_rsp_t),
      .NumClients(NumClients)
  ) u_rd (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dma_req_i(dma_req_i),
      .dma_rsp_o(rd_rsp),
      .axi_req_o(rd_axi_req),
      .axi_rsp_i(axi_rsp_i)
  );

  // WRITE SIDE
  gsk_dma_wr #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .dma_req_t (dma_req_t),
      .dma_rsp_t (dma_rsp_t),
      .NumClients(NumClients)
  ) u_wr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dma_req_i(dma_req_i),
      .dma_rsp_o(wr_rsp),
      .axi_req_o(wr_axi_req),
      .axi_rsp_i(axi_rsp_i)
  );

  // MERGE
  always_comb begin
    axi_req_o          = wr_axi_req;
    axi_req_o.ar       = rd_axi_req.ar;
    axi_req_o.ar_valid = rd_axi_req.ar_valid;
    axi_req_o.r_ready  = rd_axi_req.r_ready;
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    always_comb begin
      dma_rsp_o[c]               = rd_rsp[c];
      dma_rsp_o[c].wr_cmd_ready  = wr_rsp[c].wr_cmd_ready;
      dma_rsp_o[c].wr_data_ready = wr_rsp[c].wr_data_ready;
      dma_rsp_o[c].wr_rsp        = wr_rsp[c].wr_rsp;
      dma_rsp_o[c].wr_rsp_valid  = wr_rsp[c].wr_rsp_valid;
    end
  end

endmodule
