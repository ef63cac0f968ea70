// Staging rows of rate recovery against a mutant copy, from reset, on shared inputs.
module gsk_rr_stage_miter #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgBuild
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 clear_i,
    input logic [                    gsk_pkg::NLog2W-1:0]       n_log2_i,
    input logic                                                 chunk_valid_i,
    input logic [                                    5:0]       chunk_row_i,
    input logic [                gsk_pkg::LlrPerBeat-1:0]       chunk_mask_i,
    input logic [gsk_pkg::LlrPerBeat-1:0][gsk_pkg::RecLlrW-1:0] chunk_llr_i,
    input logic                                                 copy_i,
    input logic [                  gsk_pkg::MaxCores-1:0]       core_i,
    input logic                                                 slot_i
);

  localparam int unsigned RowW = $clog2(gsk_pkg::cfg_chan_rows(Cfg));
  localparam int unsigned RowLlrs = gsk_pkg::cfg_chan_row_llrs(Cfg);

  typedef struct packed {
    logic                                       idle;
    logic [gsk_pkg::MaxCores-1:0]               valid;
    logic                                       slot;
    logic [RowW-1:0]                            row;
    logic [RowLlrs-1:0][gsk_pkg::RecLlrW-1:0]   data;
    logic                                       done;
  } ports_t;

  ports_t gold;
  ports_t gate;
  logic   started = 1'b0;

  // RESET FIRST
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // CODE SIZE IN THE BUILD
  // Same input rule as the module's own assertion. Outside it the lane select reads past
  // its array, which gives X in each copy.
  always_comb
    if (chunk_valid_i || u_gold.copy_busy_q)
      assume (n_log2_i >= gsk_pkg::NLog2W'(5) && n_log2_i <= gsk_pkg::NLog2W'(Cfg.NMaxLog2));

  gsk_rr_stage #(
      .Cfg(Cfg)
  ) u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .n_log2_i       (n_log2_i),
      .chunk_valid_i  (chunk_valid_i),
      .chunk_row_i    (chunk_row_i),
      .chunk_mask_i   (chunk_mask_i),
      .chunk_llr_i    (chunk_llr_i),
      .idle_o         (gold.idle),
      .copy_i         (copy_i),
      .core_i         (core_i),
      .slot_i         (slot_i),
      .chan_wr_valid_o(gold.valid),
      .chan_wr_slot_o (gold.slot),
      .chan_wr_row_o  (gold.row),
      .chan_wr_data_o (gold.data),
      .copy_done_o    (gold.done)
  );

  gsk_rr_stage_mutant #(
      .Cfg(Cfg)
  ) u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .n_log2_i       (n_log2_i),
      .chunk_valid_i  (chunk_valid_i),
      .chunk_row_i    (chunk_row_i),
      .chunk_mask_i   (chunk_mask_i),
      .chunk_llr_i    (chunk_llr_i),
      .idle_o         (gate.idle),
      .copy_i         (copy_i),
      .core_i         (core_i),
      .slot_i         (slot_i),
      .chan_wr_valid_o(gate.valid),
      .chan_wr_slot_o (gate.slot),
      .chan_wr_row_o  (gate.row),
      .chan_wr_data_o (gate.data),
      .copy_done_o    (gate.done)
  );

  // EQUAL PORTS
  // The core takes the row and the data only with a write valid, so they are compared then.
  always_comb begin
    assert (gold.idle == gate.idle);
    assert (gold.valid == gate.valid);
    assert (gold.slot == gate.slot);
    assert (gold.done == gate.done);
    if (gold.valid != '0) begin
      assert (gold.row == gate.row);
      assert (gold.data == gate.data);
    end
  end

endmodule
