// Testbench top for the host interface: flat AXI ports, a DMA bridge and flat scheduler fields.
module tb_gsk_host #(
    parameter bit Small = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite
    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // AXI4 manager
    output logic [  3:0] m_axi_awid,
    output logic [ 39:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  3:0] m_axi_arid,
    output logic [ 39:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,

    // fault injection on the bridge
    input logic        inject_wr_error_i,
    input logic [39:0] inject_wr_addr_i,
    input logic        inject_rd_error_i,
    input logic [39:0] inject_rd_addr_i,
    input logic        inject_rd_one_i,
    input logic [ 7:0] inject_rd_beat_i,
    input logic        hold_rd_i,

    // decode jobs
    output logic [1:0] dec_valid_o,
    input logic [1:0] dec_ready_i,
    output logic [1:0] dec_ring_o,
    output logic [1:0][15:0] dec_seq_o,
    output logic [1:0][15:0] dec_tag_o,
    output logic [1:0][1:0] dec_region_o,
    output logic [1:0][7:0] dec_occasion_o,
    output logic [1:0] dec_last_o,
    output logic [1:0][6:0] dec_num_cands_o,
    output logic [1:0][703:0] dec_cands_o,
    output logic [1:0][2:0] dec_num_sizes_o,
    output logic [1:0][31:0] dec_sizes_o,
    output logic [1:0] dec_nmax_ten_o,
    output logic [1:0][3:0] dec_rnti_valid_o,
    output logic [1:0][63:0] dec_rnti_o,
    output logic [1:0][1:0] dec_list_log2_o,
    output logic [1:0] dec_limit_enable_o,
    output logic [1:0][7:0] dec_base_factor_o,
    output logic [1:0][7:0] dec_slope_factor_o,
    output logic [1:0][7:0] dec_gate_factor_o,
    output logic [1:0][39:0] dec_result_addr_o,

    // encode jobs
    output logic        enc_valid_o,
    input  logic        enc_ready_i,
    output logic        enc_ring_o,
    output logic [15:0] enc_seq_o,
    output logic [15:0] enc_tag_o,
    output logic        enc_loopback_o,
    output logic        enc_bit_interleave_o,
    output logic [ 9:0] enc_a_o,
    output logic [10:0] enc_k_o,
    output logic [ 1:0] enc_n_pc_o,
    output logic [13:0] enc_e_o,
    output logic [ 3:0] enc_n_log2_o,
    output logic [ 1:0] enc_mode_o,
    output logic [15:0] enc_rnti_o,
    output logic [39:0] enc_payload_addr_o,

    // candidate records
    input  logic         cand_valid_i,
    output logic         cand_ready_o,
    input  logic         cand_ring_i,
    input  logic [ 15:0] cand_seq_i,
    input  logic [  5:0] cand_index_i,
    input  logic [  2:0] cand_status_i,
    input  logic         cand_detected_i,
    input  logic [  1:0] cand_size_index_i,
    input  logic [139:0] cand_payload_i,
    input  logic [  1:0] cand_rnti_index_i,
    input  logic [ 23:0] cand_metric_i,
    input  logic [191:0] cand_path_metrics_i,
    input  logic [  2:0] cand_selected_i,
    input  logic [ 15:0] cand_cycles_i,
    input  logic [ 10:0] cand_et_index_i,

    // job completion
    input  logic        done_valid_i,
    output logic        done_ready_o,
    input  logic        done_ring_i,
    input  logic [15:0] done_seq_i,
    input  logic [ 7:0] done_status_i,

    // other units
    output logic [ 1:0]      ring_abort_o,
    output logic [ 1:0]      abort_start_o,
    output logic [ 1:0]      held_valid_o,
    output logic [ 1:0][1:0] held_region_o,
    output logic [ 1:0][7:0] held_occasion_o,
    output logic             engine_clamp_o,
    output logic             engine_rst_no,
    output logic [ 3:0]      force_release_o,
    output logic [ 3:0][1:0] region_ring_mask_o,
    output logic [ 3:0]      region_overlap_o,
    output logic             occasion_advance_o,
    input  logic [ 7:0]      occasion0_i,
    input  logic             buffer_init_busy_i,
    input  logic             ecc_corrected_i,
    input  logic             ecc_uncorrectable_i,
    input  logic             malformed_cce_i,
    input  logic             stale_cce_i,
    input  logic             scrub_pass_i,
    input  logic             log_valid_i,
    output logic             log_ready_o,
    input  logic [ 7:0]      log_code_i,
    input  logic [31:0]      log_info_i,
    output logic [ 1:0]      irq_o
);

  localparam gsk_pkg::gsk_cfg_t Cfg = Small ? gsk_pkg::GskCfgSmall : gsk_pkg::GskCfgLarge;

  gsk_pkg::gsk_axil_req_t                       axil_req;
  gsk_pkg::gsk_axil_rsp_t                       axil_rsp;
  gsk_pkg::gsk_dma_req_t                        dma_req;
  gsk_pkg::gsk_dma_rsp_t                        dma_rsp;
  gsk_pkg::gsk_dec_job_t                        dec_job         [2];
  gsk_host_pkg::gsk_enc_job_t                   enc_job;
  gsk_pkg::gsk_cand_rec_t                       cand_rec;
  gsk_host_pkg::gsk_job_done_t                  job_done;
  gsk_host_pkg::gsk_log_event_t     [ 2:0]      log_events;
  logic                             [ 2:0]      log_valids;
  logic                             [ 2:0]      log_readies;
  logic                             [ 3:0][7:0] occasions;
  gsk_pkg::gsk_region_cfg_t         [ 3:0]      region_cfg;
  logic                             [ 3:0]      region_legal;
  gsk_host_pkg::gsk_ecc_inject_t                ecc_inject;
  gsk_host_pkg::gsk_parity_inject_t             parity_inject;
  logic                                         scrub_enable;
  logic                             [23:0]      scrub_interval;
  logic                                         watchdog_enable;
  logic                             [31:0]      watchdog_limit;

  // AXI4-LITE
  assign axil_req.aw_addr  = s_axil_awaddr;
  assign axil_req.aw_prot  = s_axil_awprot;
  assign axil_req.aw_valid = s_axil_awvalid;
  assign axil_req.w_data   = s_axil_wdata;
  assign axil_req.w_strb   = s_axil_wstrb;
  assign axil_req.w_valid  = s_axil_wvalid;
  assign axil_req.b_ready  = s_axil_bready;
  assign axil_req.ar_addr  = s_axil_araddr;
  assign axil_req.ar_prot  = s_axil_arprot;
  assign axil_req.ar_valid = s_axil_arvalid;
  assign axil_req.r_ready  = s_axil_rready;
  assign s_axil_awready    = axil_rsp.aw_ready;
  assign s_axil_wready     = axil_rsp.w_ready;
  assign s_axil_bresp      = axil_rsp.b_resp;
  assign s_axil_bvalid     = axil_rsp.b_valid;
  assign s_axil_arready    = axil_rsp.ar_ready;
  assign s_axil_rdata      = axil_rsp.r_data;
  assign s_axil_rresp      = axil_rsp.r_resp;
  assign s_axil_rvalid     = axil_rsp.r_valid;

  // DMA BRIDGE
  // One read and one write at a time, each as a single burst, with error injection by address.
  // inject_rd_one_i limits an injected read error to beat inject_rd_beat_i of the read.
  logic        read_busy_q;
  logic        read_error_q;
  logic        read_one_q;
  logic [ 7:0] read_beat_q;
  logic [ 3:0] read_tag_q;
  logic        ar_pending_q;
  logic [39:0] ar_addr_q;
  logic [ 7:0] ar_len_q;
  logic        write_busy_q;
  logic        aw_pending_q;
  logic        write_error_q;
  logic [ 3:0] write_tag_q;
  logic [39:0] aw_addr_q;
  logic        data_done_q;

  assign dma_rsp.rd_cmd_ready = !read_busy_q;
  assign m_axi_arid = 4'd0;
  assign m_axi_araddr = ar_addr_q;
  assign m_axi_arlen = ar_len_q;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arvalid = ar_pending_q;
  // Read beats wait while hold_rd_i is high, so tests can place each beat in a chosen cycle.
  assign m_axi_rready = dma_req.rd_data_ready && !hold_rd_i;
  assign dma_rsp.rd_data_valid = m_axi_rvalid && read_busy_q && !ar_pending_q && !hold_rd_i;
  assign dma_rsp.rd_data.data = m_axi_rdata;
  assign dma_rsp.rd_data.tag = read_tag_q;
  assign dma_rsp.rd_data.last = m_axi_rlast;
  assign dma_rsp.rd_data.error = (m_axi_rresp != 2'b00)
      || (read_error_q && (!read_one_q || (read_beat_q == inject_rd_beat_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q  <= 1'b0;
      ar_pending_q <= 1'b0;
      read_error_q <= 1'b0;
      read_one_q   <= 1'b0;
      read_beat_q  <= '0;
      read_tag_q   <= '0;
      ar_addr_q    <= '0;
      ar_len_q     <= '0;
    end else begin
      if (dma_req.rd_cmd_valid && !read_busy_q) begin
        read_busy_q  <= 1'b1;
        ar_pending_q <= 1'b1;
        ar_addr_q    <= dma_req.rd_cmd.addr;
        ar_len_q     <= 8'(dma_req.rd_cmd.beats - 1'b1);
        read_tag_q   <= dma_req.rd_cmd.tag;
        read_error_q <= inject_rd_error_i && (dma_req.rd_cmd.addr == inject_rd_addr_i);
        read_one_q   <= inject_rd_one_i;
        read_beat_q  <= '0;
      end
      if (dma_rsp.rd_data_valid && m_axi_rready) read_beat_q <= read_beat_q + 1'b1;
      if (ar_pending_q && m_axi_arready) ar_pending_q <= 1'b0;
      if (dma_rsp.rd_data_valid && m_axi_rready && m_axi_rlast) read_busy_q <= 1'b0;
    end
  end

  assign dma_rsp.wr_cmd_ready = !write_busy_q;
  assign dma_rsp.wr_data_ready = write_busy_q && !data_done_q && m_axi_wready;
  assign m_axi_awid = 4'd0;
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = 8'd3;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awvalid = aw_pending_q;
  assign m_axi_wdata = dma_req.wr_data.data;
  assign m_axi_wstrb = dma_req.wr_data.strb;
  assign m_axi_wlast = dma_req.wr_data.last;
  assign m_axi_wvalid = write_busy_q && !data_done_q && dma_req.wr_data_valid;
  assign m_axi_bready = 1'b1;
  assign dma_rsp.wr_rsp_valid = m_axi_bvalid && write_busy_q;
  assign dma_rsp.wr_rsp.tag = write_tag_q;
  assign dma_rsp.wr_rsp.error = (m_axi_bresp != 2'b00) || write_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_busy_q  <= 1'b0;
      aw_pending_q  <= 1'b0;
      write_error_q <= 1'b0;
      write_tag_q   <= '0;
      aw_addr_q     <= '0;
      data_done_q   <= 1'b0;
    end else begin
      if (dma_req.wr_cmd_valid && !write_busy_q) begin
        write_busy_q  <= 1'b1;
        aw_pending_q  <= 1'b1;
        data_done_q   <= 1'b0;
        aw_addr_q     <= dma_req.wr_cmd.addr;
        write_tag_q   <= dma_req.wr_cmd.tag;
        write_error_q <= inject_wr_error_i && (dma_req.wr_cmd.addr == inject_wr_addr_i);
      end
      if (aw_pending_q && m_axi_awready) aw_pending_q <= 1'b0;
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) data_done_q <= 1'b1;
      if (m_axi_bvalid && write_busy_q) write_busy_q <= 1'b0;
    end
  end

  // SCHEDULER SIDE
  for (genvar ring = 0; ring < 2; ring++) begin : gen_dec_fields
    assign dec_ring_o[ring] = dec_job[ring].ring;
    assign dec_seq_o[ring] = dec_job[ring].seq;
    assign dec_tag_o[ring] = dec_job[ring].tag;
    assign dec_region_o[ring] = dec_job[ring].region;
    assign dec_occasion_o[ring] = dec_job[ring].occasion;
    assign dec_last_o[ring] = dec_job[ring].last_of_occasion;
    assign dec_num_cands_o[ring] = dec_job[ring].num_cands;
    assign dec_cands_o[ring] = dec_job[ring].cands;
    assign dec_num_sizes_o[ring] = dec_job[ring].num_sizes;
    assign dec_sizes_o[ring] = dec_job[ring].sizes;
    assign dec_nmax_ten_o[ring] = dec_job[ring].n_max_log2_ten;
    assign dec_rnti_valid_o[ring] = dec_job[ring].rnti_valid;
    assign dec_rnti_o[ring] = dec_job[ring].rnti;
    assign dec_list_log2_o[ring] = dec_job[ring].list_log2;
    assign dec_limit_enable_o[ring] = dec_job[ring].limit_enable;
    assign dec_base_factor_o[ring] = dec_job[ring].base_factor;
    assign dec_slope_factor_o[ring] = dec_job[ring].slope_factor;
    assign dec_gate_factor_o[ring] = dec_job[ring].gate_factor;
    assign dec_result_addr_o[ring] = dec_job[ring].result_addr;
  end

  assign enc_ring_o           = enc_job.ring;
  assign enc_seq_o            = enc_job.seq;
  assign enc_tag_o            = enc_job.tag;
  assign enc_loopback_o       = enc_job.loopback;
  assign enc_bit_interleave_o = enc_job.bit_interleave;
  assign enc_a_o              = enc_job.a;
  assign enc_k_o              = enc_job.k;
  assign enc_n_pc_o           = enc_job.n_pc;
  assign enc_e_o              = enc_job.e;
  assign enc_n_log2_o         = enc_job.n_log2;
  assign enc_mode_o           = enc_job.mode;
  assign enc_rnti_o           = enc_job.rnti;
  assign enc_payload_addr_o   = enc_job.payload_addr;

  always_comb begin
    cand_rec                      = '0;
    cand_rec.ring                 = cand_ring_i;
    cand_rec.seq                  = cand_seq_i;
    cand_rec.cand                 = cand_index_i;
    cand_rec.result.status        = gsk_pkg::gsk_cand_status_e'(cand_status_i);
    cand_rec.result.detected      = cand_detected_i;
    cand_rec.result.size_index    = cand_size_index_i;
    cand_rec.result.payload       = cand_payload_i;
    cand_rec.result.rnti_index    = cand_rnti_index_i;
    cand_rec.result.metric        = cand_metric_i;
    cand_rec.result.path_metrics  = cand_path_metrics_i;
    cand_rec.result.selected_path = cand_selected_i;
    cand_rec.result.cycles        = cand_cycles_i;
    cand_rec.result.et_index      = cand_et_index_i;
    job_done.ring                 = done_ring_i;
    job_done.seq                  = done_seq_i;
    job_done.status               = done_status_i;
  end

  always_comb begin
    log_events = '0;
    log_valids = '0;
    log_events[0].code = log_code_i;
    log_events[0].info = log_info_i;
    log_valids[0] = log_valid_i;
    occasions = '0;
    occasions[0] = occasion0_i;
  end
  assign log_ready_o = log_readies[0];

  gsk_host #(
      .Cfg(Cfg)
  ) u_host (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .axil_req_i          (axil_req),
      .axil_rsp_o          (axil_rsp),
      .dma_req_o           (dma_req),
      .dma_rsp_i           (dma_rsp),
      .dec_job_o           (dec_job),
      .dec_job_valid_o     (dec_valid_o),
      .dec_job_ready_i     (dec_ready_i),
      .enc_job_o           (enc_job),
      .enc_job_valid_o     (enc_valid_o),
      .enc_job_ready_i     (enc_ready_i),
      .cand_rec_i          (cand_rec),
      .cand_rec_valid_i    (cand_valid_i),
      .cand_rec_ready_o    (cand_ready_o),
      .job_done_i          (job_done),
      .job_done_valid_i    (done_valid_i),
      .job_done_ready_o    (done_ready_o),
      .ring_abort_o        (ring_abort_o),
      .abort_start_o       (abort_start_o),
      .held_valid_o        (held_valid_o),
      .held_region_o       (held_region_o),
      .held_occasion_o     (held_occasion_o),
      .engine_clamp_o      (engine_clamp_o),
      .engine_rst_no       (engine_rst_no),
      .occasion_advance_o  (occasion_advance_o),
      .region_cfg_o        (region_cfg),
      .region_ring_mask_o  (region_ring_mask_o),
      .region_legal_o      (region_legal),
      .region_overlap_o    (region_overlap_o),
      .force_release_o     (force_release_o),
      .occasion_i          (occasions),
      .buffer_init_busy_i  (buffer_init_busy_i),
      .stream_hold_i       (gsk_pkg::StreamHoldNone),
      .stream_hold_user_i  ('0),
      .scrub_enable_o      (scrub_enable),
      .scrub_interval_o    (scrub_interval),
      .watchdog_enable_o   (watchdog_enable),
      .watchdog_limit_o    (watchdog_limit),
      .ecc_inject_o        (ecc_inject),
      .ecc_inject_done_i   (1'b0),
      .parity_inject_o     (parity_inject),
      .parity_inject_done_i(1'b0),
      .ecc_corrected_i     (ecc_corrected_i),
      .ecc_uncorrectable_i (ecc_uncorrectable_i),
      .malformed_cce_i     (malformed_cce_i),
      .stale_cce_i         (stale_cce_i),
      .scrub_pass_i        (scrub_pass_i),
      .log_event_i         (log_events),
      .log_valid_i         (log_valids),
      .log_ready_o         (log_readies),
      .irq_o               (irq_o)
  );

endmodule
