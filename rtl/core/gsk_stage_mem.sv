// Stage LLR banks of the SCL datapath, L banks per stage in flops with word parity.
module gsk_stage_mem #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned NumPe = Cfg.NumPe,
    localparam int unsigned NumStages = Cfg.NMaxLog2,
    localparam int unsigned StageW = (NumStages > 1) ? $clog2(NumStages) : 1,
    localparam int unsigned MaxWords = (gsk_pkg::cfg_n_max(
        Cfg
    ) / 2 > NumPe) ? gsk_pkg::cfg_n_max(
        Cfg
    ) / 2 / NumPe : 1,
    localparam int unsigned WordW = (MaxWords > 1) ? $clog2(MaxWords) : 1,
    localparam int unsigned LlrW = gsk_pkg::IntLlrW
) (
    input  logic                                         clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                         init_i,       // task start
    // read
    input  logic                                         rd_valid_i,
    input  logic               [  StageW-1:0]            rd_stage_i,
    input  logic               [   WordW-1:0]            rd_word_a_i,
    input  logic               [   WordW-1:0]            rd_word_b_i,
    input  logic               [NumPaths-1:0][PathW-1:0] rd_bank_i,
    input  logic               [NumPaths-1:0]            rd_check_i,   // paths whose read counts
    output gsk_core_pkg::llr_t [NumPaths-1:0][NumPe-1:0] rd_a_o,
    output gsk_core_pkg::llr_t [NumPaths-1:0][NumPe-1:0] rd_b_o,
    output logic                                         rd_error_o,
    // write
    input  logic                                         wr_valid_i,
    input  logic               [  StageW-1:0]            wr_stage_i,
    input  logic               [   WordW-1:0]            wr_word_i,
    input  logic               [NumPaths-1:0]            wr_mask_i,
    input  logic               [NumPaths-1:0][PathW-1:0] wr_bank_i,
    input  gsk_core_pkg::llr_t [NumPaths-1:0][NumPe-1:0] wr_data_i,
    input  logic                                         wr_flip_i
);

  import gsk_core_pkg::*;

  typedef llr_t [NumPe-1:0] word_t;

  function automatic int unsigned stage_llrs(int unsigned stage);
    return ((1 << stage) < NumPe) ? (1 << stage) : NumPe;
  endfunction

  function automatic int unsigned stage_words(int unsigned stage);
    return ((1 << stage) > NumPe) ? (1 << stage) / NumPe : 1;
  endfunction

  // WRITE DATA PER BANK
  word_t [NumPaths-1:0] bank_wdata;
  logic  [NumPaths-1:0] bank_we;
  logic  [NumPaths-1:0] bank_flip;

  always_comb begin
    bank_wdata = '0;
    bank_we    = '0;
    for (int unsigned k = 0; k < NumPaths; k++) begin
      for (int unsigned l = 0; l < NumPaths; l++) begin
        if (wr_mask_i[l] && wr_bank_i[l] == PathW'(k)) begin
          bank_wdata[k] |= wr_data_i[l];
          bank_we[k] = 1'b1;
        end
      end
    end
    // Injected error goes to the lowest bank written.
    bank_flip = '0;
    for (int unsigned k = 0; k < NumPaths; k++) begin
      if (bank_we[k] && bank_flip == '0) bank_flip[k] = wr_flip_i;
    end
  end

  // BANKS
  word_t [NumStages-1:0][NumPaths-1:0] stage_a;
  word_t [NumStages-1:0][NumPaths-1:0] stage_b;
  logic  [NumStages-1:0][NumPaths-1:0] stage_error;

  for (genvar t = 0; t < NumStages; t++) begin : g_stage
    localparam int unsigned Llrs = stage_llrs(t);
    localparam int unsigned Words = stage_words(t);
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1;
    localparam int unsigned Reads = (Words > 1) ? 2 : 1;
    localparam int unsigned Half = (t > 0) ? (1 << t) / 2 : 1;

    for (genvar k = 0; k < NumPaths; k++) begin : g_bank
      logic [Reads-1:0][    AddrW-1:0] raddr;
      logic [Reads-1:0][Llrs*LlrW-1:0] rdata;
      logic [Reads-1:0]                rerror;
      logic                            we;

      assign we = wr_valid_i && wr_stage_i == StageW'(t) && bank_we[k];

      if (Words > 1) begin : g_two_reads
        assign raddr[0] = AddrW'(rd_word_a_i);
        assign raddr[1] = AddrW'(rd_word_b_i);
      end else begin : g_one_read
        assign raddr[0] = '0;
      end

      gsk_regarray #(
          .Words   (Words),
          .Width   (Llrs * LlrW),
          .NumReads(Reads)
      ) u_bank (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .we_i         (we),
          .waddr_i      (AddrW'(wr_word_i)),
          .wdata_i      (bank_wdata[k][Llrs-1:0]),
          .parity_flip_i(bank_flip[k]),
          .raddr_i      (raddr),
          .rdata_o      (rdata),
          .rerror_o     (rerror)
      );

      // Small stages hold the whole parent in one word, split here into its halves.
      always_comb begin
        stage_a[t][k] = '0;
        stage_b[t][k] = '0;
        if (Words > 1) begin
          stage_a[t][k] = word_t'(rdata[0]);
          stage_b[t][k] = word_t'(rdata[Reads-1]);
        end else if (t == 0) begin
          stage_a[t][k][0] = llr_t'(rdata[0]);
        end else begin
          for (int unsigned i = 0; i < Half; i++) begin
            stage_a[t][k][i] = rdata[0][i*LlrW+:LlrW];
            stage_b[t][k][i] = rdata[0][(Half+i)*LlrW+:LlrW];
          end
        end
      end
      assign stage_error[t][k] = |rerror;
    end
  end

  // STAGE AND BANK SELECT
  word_t [NumPaths-1:0] bank_a;
  word_t [NumPaths-1:0] bank_b;
  logic  [NumPaths-1:0] bank_error;

  assign bank_a     = stage_a[rd_stage_i];
  assign bank_b     = stage_b[rd_stage_i];
  assign bank_error = stage_error[rd_stage_i];

  always_comb begin
    rd_error_o = 1'b0;
    for (int unsigned l = 0; l < NumPaths; l++) begin
      rd_a_o[l] = bank_a[rd_bank_i[l]];
      rd_b_o[l] = bank_b[rd_bank_i[l]];
      if (rd_valid_i && rd_check_i[l] && bank_error[rd_bank_i[l]]) rd_error_o = 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow of the words written since the task started.
  logic [NumStages-1:0][NumPaths-1:0][MaxWords-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (init_i) begin
      written_q <= '0;
    end else if (wr_valid_i) begin
      for (int unsigned k = 0; k < NumPaths; k++) begin
        if (bank_we[k]) written_q[wr_stage_i][k][wr_word_i] <= 1'b1;
      end
    end
  end

  logic read_unwritten;
  always_comb begin
    read_unwritten = 1'b0;
    for (int unsigned l = 0; l < NumPaths; l++) begin
      if (rd_check_i[l] && !written_q[rd_stage_i][rd_bank_i[l]][rd_word_a_i]) read_unwritten = 1'b1;
      if (rd_check_i[l] && stage_words(
              32'(rd_stage_i)
          ) > 1 && !written_q[rd_stage_i][rd_bank_i[l]][rd_word_b_i])
        read_unwritten = 1'b1;
    end
  end

  read_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i && !init_i |->
      !read_unwritten);

  read_stage_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |->
      32'(rd_stage_i) < NumStages);

  write_stage_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |->
      32'(wr_stage_i) < NumStages);

  one_writer_per_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> $countones(
      wr_mask_i
  ) == $countones(
      bank_we
  ));
`endif

endmodule
