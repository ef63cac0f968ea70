// Partial sums of every path: banked left-child codewords and the upward combine.
module gsk_psum #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned NumStages = Cfg.NMaxLog2,
    localparam int unsigned StageW = (NumStages > 1) ? $clog2(NumStages) : 1,
    localparam int unsigned NLog2W = gsk_pkg::NLog2W,
    localparam int unsigned BetaW = gsk_pkg::cfg_n_max(Cfg) / 2,
    localparam int unsigned SmallSize = 4
) (
    input  logic                               clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               init_i,
    input  logic                               flush_i,
    input  logic [NumPaths-1:0]                active_i,
    // node codeword
    input  logic                               load_i,
    input  logic [  NLog2W-1:0]                load_size_log2_i,
    input  logic                               load_small_i,
    input  logic [NumPaths-1:0][SmallSize-1:0] load_codeword_i,
    input  logic [NumPaths-1:0]                load_fill_i,
    // one combine level with the stored left sibling
    input  logic                               level_i,
    input  logic [  StageW-1:0]                level_stage_i,
    // store the combined codeword as a left child
    input  logic                               write_i,
    input  logic [  StageW-1:0]                write_stage_i,
    // clones of the path controller
    input  logic                               clone_valid_i,
    input  logic [NumPaths-1:0][    PathW-1:0] clone_parent_i,
    input  logic [NumPaths-1:0]                clone_active_i,
    // combined codeword, the partial sums of the next g step
    output logic [NumPaths-1:0][    BetaW-1:0] beta_o,
    output logic                               parity_error_o
);

  typedef logic [BetaW-1:0] beta_t;

  // PARTIAL-SUM BANK TABLE
  // The table answers a lookup and an allocation in the cycle of the request, so it is laid
  // out and timed with the partial sums.
  logic [NumPaths-1:0][PathW-1:0] lookup_bank;
  logic [NumPaths-1:0][PathW-1:0] alloc_bank;

  gsk_bank_table #(
      .Cfg      (Cfg),
      .NumStages(NumStages)
  ) u_ps_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (flush_i),
      .active_i      (active_i),
      .lookup_stage_i(level_stage_i),
      .lookup_bank_o (lookup_bank),
      .alloc_valid_i (write_i),
      .alloc_stage_i (write_stage_i),
      .alloc_mask_i  (active_i),
      .alloc_bank_o  (alloc_bank),
      .clone_valid_i (clone_valid_i),
      .clone_parent_i(clone_parent_i),
      .clone_active_i(clone_active_i)
  );

  // COMBINED CODEWORD REGISTER
  beta_t [NumPaths-1:0] x_q;

  assign beta_o = x_q;

  // DELAYED WRITE
  // The banks are written a cycle after the allocation, from registered bank numbers, to take
  // the bank table off the write path. x_q holds still in that cycle, because a write never
  // shares its cycle with a load or a combine level, and no combine level follows a write
  // directly.
  logic                           write_q;
  logic [  StageW-1:0]            write_stage_q;
  logic [NumPaths-1:0]            write_mask_q;
  logic [NumPaths-1:0][PathW-1:0] write_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      write_stage_q <= write_stage_i;
      write_mask_q  <= active_i;
      write_bank_q  <= alloc_bank;
    end
  end

  // WRITE DATA PER BANK
  beta_t [NumPaths-1:0] bank_wdata;
  logic  [NumPaths-1:0] bank_we;

  always_comb begin
    bank_wdata = '0;
    bank_we    = '0;
    for (int unsigned k = 0; k < NumPaths; k++) begin
      for (int unsigned l = 0; l < NumPaths; l++) begin
        if (write_mask_q[l] && write_bank_q[l] == PathW'(k)) begin
          bank_wdata[k] |= x_q[l];
          bank_we[k] = 1'b1;
        end
      end
    end
  end

  // BANKS
  beta_t [NumStages-1:0][NumPaths-1:0] stage_word;
  logic  [NumStages-1:0][NumPaths-1:0] stage_error;

  for (genvar t = 0; t < NumStages; t++) begin : g_stage
    localparam int unsigned Bits = 1 << t;
    for (genvar k = 0; k < NumPaths; k++) begin : g_bank
      logic [Bits-1:0] rdata;
      logic            rerror;

      gsk_regarray #(
          .Words   (1),
          .Width   (Bits),
          .NumReads(1)
      ) u_bank (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .we_i         (write_q && write_stage_q == StageW'(t) && bank_we[k]),
          .waddr_i      (1'b0),
          .wdata_i      (bank_wdata[k][Bits-1:0]),
          .parity_flip_i(1'b0),
          .raddr_i      (1'b0),
          .rdata_o      (rdata),
          .rerror_o     (rerror)
      );

      assign stage_word[t][k]  = BetaW'(rdata);
      assign stage_error[t][k] = rerror;
    end
  end

  // COMBINE LEVEL
  // The parent of a right child is (left xor right, right), in that bit order.
  beta_t [ NumPaths-1:0]               left;
  beta_t [NumStages-1:0][NumPaths-1:0] level_word;
  beta_t [ NumPaths-1:0]               x_next;
  logic  [ NumPaths-1:0]               left_error;

  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      left[l]       = stage_word[level_stage_i][lookup_bank[l]];
      left_error[l] = active_i[l] && stage_error[level_stage_i][lookup_bank[l]];
    end
  end

  assign x_next = level_word[level_stage_i];

  for (genvar t = 0; t < NumStages; t++) begin : g_level
    localparam int unsigned Bits = 1 << t;
    for (genvar l = 0; l < NumPaths; l++) begin : g_path
      assign level_word[t][l] = BetaW'({x_q[l][Bits-1:0], left[l][Bits-1:0] ^ x_q[l][Bits-1:0]});
    end
  end

  // NODE CODEWORD
  beta_t                size_mask;
  beta_t [NumPaths-1:0] x_load;

  always_comb begin
    size_mask = '0;
    for (int unsigned t = 0; t < NumStages; t++) begin
      if (load_size_log2_i == NLog2W'(t)) size_mask = BetaW'(((BetaW + 1)'(1) << (1 << t)) - 1'b1);
    end
    for (int unsigned l = 0; l < NumPaths; l++) begin
      if (load_small_i) x_load[l] = BetaW'(load_codeword_i[l]) & size_mask;
      else x_load[l] = load_fill_i[l] ? size_mask : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) x_q <= x_load;
    else if (level_i) x_q <= x_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_error_o <= 1'b0;
    end else begin
      parity_error_o <= level_i && (|left_error);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumStages-1:0][NumPaths-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (init_i) begin
      written_q <= '0;
    end else if (write_q) begin
      written_q[write_stage_q] <= written_q[write_stage_q] | bank_we;
    end
  end

  logic read_unwritten;
  always_comb begin
    read_unwritten = 1'b0;
    for (int unsigned l = 0; l < NumPaths; l++) begin
      if (active_i[l] && !written_q[level_stage_i][lookup_bank[l]]) read_unwritten = 1'b1;
    end
  end

  level_reads_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_i |-> !read_unwritten);

  one_operation_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({load_i, level_i, write_i}));

  // The delayed write must land before any combine level reads the banks.
  no_level_behind_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q |-> !level_i);

  small_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i && load_small_i |->
      load_size_log2_i inside {NLog2W'(1), NLog2W'(2)});
`endif

endmodule
