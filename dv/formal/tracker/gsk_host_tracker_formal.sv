// Proof harness for the job tracker: free inputs, reset first, allocation only into a free entry.
module gsk_host_tracker_formal (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_valid_i,
    input gsk_host_pkg::gsk_alloc_t alloc_i,
    input logic resolve_valid_i,
    input gsk_host_pkg::gsk_resolve_t resolve_i,
    input logic [gsk_host_pkg::NumRings-1:0] dispatch_valid_i,
    input logic [gsk_host_pkg::NumRings-1:0][gsk_host_pkg::EntryW-1:0] dispatch_entry_i,
    input logic [gsk_host_pkg::NumRings-1:0] abort_start_i,
    input logic clamp_i,
    input logic [gsk_host_pkg::NumRings-1:0][gsk_pkg::AxiAddrW-1:0] cpl_base_i,
    input logic [gsk_host_pkg::NumRings-1:0][gsk_host_pkg::RingLog2W-1:0] cpl_log2_i,
    input logic [gsk_host_pkg::NumRings-1:0][gsk_host_pkg::RingIdxW-1:0] cpl_prod_i,
    input logic [gsk_host_pkg::NumRings-1:0][gsk_host_pkg::RingIdxW-1:0] cpl_cons_i,
    input gsk_host_pkg::gsk_job_done_t job_done_i,
    input logic job_done_valid_i,
    input gsk_pkg::gsk_cand_rec_t cand_rec_i,
    input logic cand_rec_valid_i,
    input logic wr_cmd_ready_i,
    input logic wr_data_ready_i,
    input gsk_pkg::gsk_dma_wrsp_t wr_rsp_i,
    input logic wr_rsp_valid_i,
    input logic log_ready_i
);

  logic [gsk_host_pkg::NumRings-1:0][gsk_host_pkg::InFlightW-1:0] in_flight;
  logic started = 1'b0;

  // RESET FIRST
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // The fetch allocates only while the ring has a free entry.
  always_comb
    if (alloc_valid_i)
      assume (in_flight[alloc_i.ring] < gsk_host_pkg::InFlightW'(gsk_host_pkg::JobsPerRing));

  gsk_host_tracker u_tracker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_i         (alloc_i),
      .resolve_valid_i (resolve_valid_i),
      .resolve_i       (resolve_i),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_entry_i(dispatch_entry_i),
      .abort_start_i   (abort_start_i),
      .clamp_i         (clamp_i),
      .cpl_base_i      (cpl_base_i),
      .cpl_log2_i      (cpl_log2_i),
      .cpl_prod_i      (cpl_prod_i),
      .cpl_cons_i      (cpl_cons_i),
      .cpl_prod_inc_o  (),
      .fatal_set_o     (),
      .in_flight_o     (in_flight),
      .next_seq_o      (),
      .entry_live_o    (),
      .job_done_i      (job_done_i),
      .job_done_valid_i(job_done_valid_i),
      .job_done_ready_o(),
      .cand_rec_i      (cand_rec_i),
      .cand_rec_valid_i(cand_rec_valid_i),
      .cand_rec_ready_o(),
      .wr_cmd_o        (),
      .wr_cmd_valid_o  (),
      .wr_cmd_ready_i  (wr_cmd_ready_i),
      .wr_data_o       (),
      .wr_data_valid_o (),
      .wr_data_ready_i (wr_data_ready_i),
      .wr_rsp_i        (wr_rsp_i),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_ready_o  (),
      .log_event_o     (),
      .log_valid_o     (),
      .log_ready_i     (log_ready_i),
      .job_record_o    (),
      .cand_record_o   ()
  );

endmodule
