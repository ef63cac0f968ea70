// Frozen-set walk of the encoder against a mutant copy, from reset, on shared inputs.
module gsk_enc_walk_miter #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgBuild,
    localparam int unsigned CountW = gsk_pkg::EncAW + 2
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        start_i,
    input logic                  [gsk_pkg::NLog2W-1:0] n_log2_i,
    input logic                  [         CountW-1:0] k_i,
    input logic                  [                1:0] n_pc_i,
    input logic                                        n_pc_wm_i,
    input logic                  [ gsk_pkg::EncEW-1:0] e_i,
    input gsk_pkg::gsk_rm_mode_e                       mode_i,
    input logic                                        shift_i
);

  logic started = 1'b0;
  logic loaded_q;

  // RESET FIRST
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // FIRST START SEEN
  // The bound register has no reset, so it is compared once a start has loaded both copies.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) loaded_q <= 1'b0;
    else if (start_i) loaded_q <= 1'b1;
  end

  gsk_enc_walk #(
      .Cfg(Cfg)
  ) u_gold (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .n_log2_i (n_log2_i),
      .k_i      (k_i),
      .n_pc_i   (n_pc_i),
      .n_pc_wm_i(n_pc_wm_i),
      .e_i      (e_i),
      .mode_i   (mode_i),
      .done_o   (),
      .shift_i  (shift_i),
      .info_o   (),
      .pc_o     ()
  );

  gsk_enc_walk_mutant #(
      .Cfg(Cfg)
  ) u_gate (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .n_log2_i (n_log2_i),
      .k_i      (k_i),
      .n_pc_i   (n_pc_i),
      .n_pc_wm_i(n_pc_wm_i),
      .e_i      (e_i),
      .mode_i   (mode_i),
      .done_o   (),
      .shift_i  (shift_i),
      .info_o   (),
      .pc_o     ()
  );

  // EQUAL BOUND
  // The mutated line drives only bound_q, so equal bounds make every other register and
  // every port of the two copies equal.
  always_comb begin
    if (rst_ni && loaded_q) assert (u_gold.bound_q == u_gate.bound_q);
  end

endmodule
