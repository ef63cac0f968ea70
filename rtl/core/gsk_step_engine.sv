// f and g steps of all paths in lock-step: operand read, P elements per path, stage write.
module gsk_step_engine #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type step_cmd_t = gsk_core_pkg::gsk_step_cmd_t,
    localparam int unsigned NumPaths = Cfg.NumPaths,
    localparam int unsigned PathW = gsk_pkg::cfg_path_w(Cfg),
    localparam int unsigned NumPe = Cfg.NumPe,
    localparam int unsigned PeLog2 = $clog2(Cfg.NumPe),
    localparam int unsigned NumStages = Cfg.NMaxLog2,
    localparam int unsigned StageW = (NumStages > 1) ? $clog2(NumStages) : 1,
    localparam int unsigned NLog2W = gsk_pkg::NLog2W,
    localparam int unsigned BetaW = gsk_pkg::cfg_n_max(Cfg) / 2,
    localparam int unsigned MaxWords = (BetaW > NumPe) ? BetaW / NumPe : 1,
    localparam int unsigned WordW = (MaxWords > 1) ? $clog2(MaxWords) : 1,
    localparam int unsigned ChunkCountW = $clog2(MaxWords + 1),
    localparam int unsigned Rows = gsk_pkg::cfg_chan_rows(Cfg),
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1,
    localparam int unsigned ChanAddrW = RowW + 1,
    localparam int unsigned RowLlrs = gsk_pkg::cfg_chan_row_llrs(Cfg),
    localparam int unsigned RecLlrW = gsk_pkg::RecLlrW
) (
    input  logic                                            clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                            flush_i,
    input  logic                                            init_i,
    input  logic               [   NLog2W-1:0]              n_log2_i,
    input  logic                                            chan_slot_i,
    input  logic               [ NumPaths-1:0]              active_i,
    // step commands
    input  logic                                            cmd_valid_i,
    output logic                                            cmd_ready_o,
    input  step_cmd_t                                       cmd_i,
    input  logic               [ NumPaths-1:0][  BetaW-1:0] beta_i,
    // channel slot read
    output logic                                            chan_re_o,
    output logic               [ChanAddrW-1:0]              chan_raddr_o,
    input  logic               [  RowLlrs-1:0][RecLlrW-1:0] chan_rdata_i,
    // clones of the path controller
    input  logic                                            clone_valid_i,
    input  logic               [ NumPaths-1:0][  PathW-1:0] clone_parent_i,
    input  logic               [ NumPaths-1:0]              clone_active_i,
    // results
    output logic                                            res_valid_o,
    output gsk_core_pkg::llr_t [ NumPaths-1:0][  NumPe-1:0] res_o,
    output logic                                            res_node_alpha_o,
    output logic                                            res_node_more_o,
    output logic                                            res_node_last_o,
    output logic                                            res_first_o,       // first chunk
    output logic                                            res_final_o,       // last chunk
    output logic                                            idle_o,
    input  logic                                            parity_inject_i,
    output logic                                            parity_error_o
);

  import gsk_core_pkg::*;

  typedef llr_t [NumPaths-1:0][NumPe-1:0] lane_t;
  typedef logic [NumPaths-1:0][PathW-1:0] map_t;

  function automatic logic [ChunkCountW-1:0] chunk_count(logic [NLog2W-1:0] stage);
    // Child of a parent of 2^stage LLRs, P results a chunk.
    if (stage > NLog2W'(PeLog2 + 1)) return ChunkCountW'(1) << (stage - NLog2W'(PeLog2 + 1));
    return ChunkCountW'(1);
  endfunction

  // LLR BANK TABLE
  // The table answers a lookup and an allocation in the cycle of the request, so it is laid
  // out and timed with the engine.
  logic [  StageW-1:0] lookup_stage;
  map_t                lookup_bank;
  logic                alloc_valid;
  logic [  StageW-1:0] alloc_stage;
  logic [NumPaths-1:0] alloc_mask;
  map_t                alloc_bank;

  gsk_bank_table #(
      .Cfg      (Cfg),
      .NumStages(NumStages)
  ) u_llr_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (flush_i),
      .active_i      (active_i),
      .lookup_stage_i(lookup_stage),
      .lookup_bank_o (lookup_bank),
      .alloc_valid_i (alloc_valid),
      .alloc_stage_i (alloc_stage),
      .alloc_mask_i  (alloc_mask),
      .alloc_bank_o  (alloc_bank),
      .clone_valid_i (clone_valid_i),
      .clone_parent_i(clone_parent_i),
      .clone_active_i(clone_active_i)
  );

  // COMMAND REGISTER
  step_cmd_t                   cmd_q;
  logic                        issuing_q;  // further chunks of an array command
  logic      [ChunkCountW-1:0] chunks_q;
  logic      [ChunkCountW-1:0] next_chunk_q;
  map_t                        map_q;
  logic                        chan_busy;
  logic                        drained;
  logic                        accept;
  logic                        accept_chan;
  logic                        opnd_valid_q;
  logic                        res_valid_q;

  assign drained     = !opnd_valid_q && !res_valid_q;
  assign cmd_ready_o = !issuing_q && !chan_busy && (cmd_i.forward || drained);
  assign accept      = cmd_valid_i && cmd_ready_o;
  assign accept_chan = accept && !cmd_i.forward && cmd_i.stage == n_log2_i;

  // ARRAY ISSUE
  step_cmd_t                   issue_cmd;
  logic      [ChunkCountW-1:0] issue_chunk;
  logic      [ChunkCountW-1:0] issue_chunks;
  logic                        issue_array;
  map_t                        issue_map;

  // The read address is chosen by issuing_q alone, not by the accept, so the stage and bank
  // selects start at registers. A new command is only accepted while issuing_q is low.
  always_comb begin
    issue_cmd    = issuing_q ? cmd_q : cmd_i;
    issue_chunk  = issuing_q ? next_chunk_q : '0;
    issue_chunks = issuing_q ? chunks_q : chunk_count(cmd_i.stage);
    issue_array  = (accept && !cmd_i.forward && !accept_chan) || issuing_q;
    issue_map    = issuing_q ? map_q : alloc_bank;
  end

  assign lookup_stage = StageW'(issue_cmd.stage);
  assign alloc_valid  = accept;
  assign alloc_stage  = StageW'(cmd_i.stage - NLog2W'(1));
  assign alloc_mask   = active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q    <= 1'b0;
      next_chunk_q <= '0;
      chunks_q     <= '0;
    end else if (flush_i) begin
      issuing_q    <= 1'b0;
      next_chunk_q <= '0;
    end else begin
      if (accept) chunks_q <= chunk_count(cmd_i.stage);
      if (issue_array) begin
        next_chunk_q <= issue_chunk + 1'b1;
        issuing_q    <= issue_chunk + 1'b1 != issue_chunks;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd_q <= cmd_i;
      map_q <= alloc_bank;
    end
  end

  // Stage memory read of one chunk: words j and j + chunks of the parent.
  lane_t                mem_a;
  lane_t                mem_b;
  logic                 mem_error;
  logic  [   WordW-1:0] word_a;
  logic  [   WordW-1:0] word_b;
  logic                 res_we;
  logic  [  StageW-1:0] res_stage;
  logic  [   WordW-1:0] res_word;
  logic  [NumPaths-1:0] res_mask_q;
  map_t                 res_map_q;
  lane_t                res_q;
  logic                 flip_pending_q;
  logic                 flip_write;

  assign word_a = WordW'(issue_chunk);
  assign word_b = WordW'(issue_chunk + issue_chunks);

  gsk_stage_mem #(
      .Cfg(Cfg)
  ) u_stage_mem (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_i     (init_i),
      .rd_valid_i (issue_array),
      .rd_stage_i (StageW'(issue_cmd.stage)),
      .rd_word_a_i(word_a),
      .rd_word_b_i(word_b),
      .rd_bank_i  (lookup_bank),
      .rd_check_i (active_i),
      .rd_a_o     (mem_a),
      .rd_b_o     (mem_b),
      .rd_error_o (mem_error),
      .wr_valid_i (res_we),
      .wr_stage_i (res_stage),
      .wr_word_i  (res_word),
      .wr_mask_i  (res_mask_q),
      .wr_bank_i  (res_map_q),
      .wr_data_i  (res_q),
      .wr_flip_i  (flip_pending_q && flip_write)
  );

  // CHANNEL ISSUE
  // Row r holds y[2Pr .. 2Pr+2P-1], so chunk pairs read a row of each half (A then B).
  logic [ChunkCountW-1:0]              chan_reads_q;  // rows still to read
  logic [ChunkCountW-1:0]              chan_index_q;  // next read
  logic                                chan_single_q;  // the whole code sits in row 0
  logic                                chan_data_q;  // read data arrives this cycle
  logic                                chan_data_b_q;  // the arriving row is a B row
  logic [ChunkCountW-1:0]              chan_data_chunk_q;
  logic                                chan_hi_q;  // upper halves waiting
  logic [ChunkCountW-1:0]              chan_hi_chunk_q;
  logic [    RowLlrs-1:0][RecLlrW-1:0] hold_a_q;
  logic [      NumPe-1:0][RecLlrW-1:0] hold_a_hi_q;
  logic [      NumPe-1:0][RecLlrW-1:0] hold_b_hi_q;
  logic                                chan_read;
  logic [ChunkCountW-1:0]              chan_read_index;
  logic [ChunkCountW-1:0]              chan_half_rows;
  logic [       RowW-1:0]              chan_row;

  assign chan_busy = (chan_reads_q != '0) || chan_data_q || chan_hi_q;
  assign chan_read = accept_chan || (chan_reads_q != '0);
  assign chan_read_index = accept_chan ? '0 : chan_index_q;
  assign chan_half_rows = chunks_q >> 1;

  always_comb begin
    chan_row = RowW'(chan_read_index >> 1);
    if (!accept_chan && chan_read_index[0])
      chan_row = RowW'((chan_read_index >> 1) + chan_half_rows);
  end

  assign chan_re_o    = chan_read;
  assign chan_raddr_o = {chan_slot_i, chan_row};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_reads_q      <= '0;
      chan_index_q      <= '0;
      chan_single_q     <= 1'b0;
      chan_data_q       <= 1'b0;
      chan_data_b_q     <= 1'b0;
      chan_data_chunk_q <= '0;
      chan_hi_q         <= 1'b0;
      chan_hi_chunk_q   <= '0;
    end else if (flush_i) begin
      chan_reads_q <= '0;
      chan_data_q  <= 1'b0;
      chan_hi_q    <= 1'b0;
    end else begin
      chan_data_q <= chan_read;
      chan_data_b_q <= chan_read_index[0];
      chan_data_chunk_q <= (chan_read_index >> 1) << 1;
      if (accept_chan) begin
        chan_single_q <= n_log2_i <= NLog2W'(PeLog2 + 1);
        chan_reads_q  <= (n_log2_i <= NLog2W'(PeLog2 + 1)) ? '0 : chunk_count(cmd_i.stage) - 1'b1;
        chan_index_q  <= ChunkCountW'(1);
      end else if (chan_reads_q != '0) begin
        chan_reads_q <= chan_reads_q - 1'b1;
        chan_index_q <= chan_index_q + 1'b1;
      end
      chan_hi_q <= chan_data_q && chan_data_b_q && !chan_single_q;
      if (chan_data_q && chan_data_b_q) chan_hi_chunk_q <= chan_data_chunk_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chan_data_q && !chan_data_b_q) hold_a_q <= chan_rdata_i;
    if (chan_data_q && chan_data_b_q) begin
      hold_a_hi_q <= hold_a_q[RowLlrs-1:NumPe];
      hold_b_hi_q <= chan_rdata_i[RowLlrs-1:NumPe];
    end
  end

  // Channel operands, the same for every path.
  llr_t [      NumPe-1:0] chan_a;
  llr_t [      NumPe-1:0] chan_b;
  logic                   chan_opnd;
  logic [ChunkCountW-1:0] chan_chunk;
  logic [     NLog2W-1:0] half_log2;

  function automatic llr_t widen(logic [RecLlrW-1:0] value);
    return llr_t'(signed'(value));
  endfunction

  assign half_log2 = n_log2_i - NLog2W'(1);

  always_comb begin
    chan_a     = '0;
    chan_b     = '0;
    chan_opnd  = 1'b0;
    chan_chunk = '0;
    if (chan_data_q && chan_single_q) begin
      chan_opnd = 1'b1;
      for (int unsigned i = 0; i < NumPe; i++) begin
        if (i < (1 << half_log2)) begin
          chan_a[i] = widen(chan_rdata_i[i]);
          chan_b[i] = widen(chan_rdata_i[i+(1<<half_log2)]);
        end
      end
    end else if (chan_data_q && chan_data_b_q) begin
      chan_opnd  = 1'b1;
      chan_chunk = chan_data_chunk_q;
      for (int unsigned i = 0; i < NumPe; i++) begin
        chan_a[i] = widen(hold_a_q[i]);
        chan_b[i] = widen(chan_rdata_i[i]);
      end
    end else if (chan_hi_q) begin
      chan_opnd  = 1'b1;
      chan_chunk = chan_hi_chunk_q;
      for (int unsigned i = 0; i < NumPe; i++) begin
        chan_a[i] = widen(hold_a_hi_q[i]);
        chan_b[i] = widen(hold_b_hi_q[i]);
      end
    end
  end

  // OPERAND STAGE
  logic                        opnd_fwd_q;
  step_cmd_t                   opnd_cmd_q;
  logic      [ChunkCountW-1:0] opnd_chunk_q;
  logic                        opnd_final_q;
  map_t                        opnd_map_q;
  logic      [   NumPaths-1:0] opnd_mask_q;
  lane_t                       opnd_a_q;
  lane_t                       opnd_b_q;
  logic                        opnd_load;
  logic                        opnd_fwd_load;

  assign opnd_fwd_load = accept && cmd_i.forward;
  assign opnd_load     = issue_array || opnd_fwd_load || chan_opnd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_valid_q <= 1'b0;
    end else if (flush_i) begin
      opnd_valid_q <= 1'b0;
    end else begin
      opnd_valid_q <= opnd_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opnd_load) begin
      opnd_fwd_q  <= opnd_fwd_load;
      opnd_mask_q <= active_i;
      if (chan_opnd) begin
        opnd_cmd_q   <= cmd_q;
        opnd_chunk_q <= chan_chunk;
        opnd_final_q <= chan_chunk == chunks_q - 1'b1;
        opnd_map_q   <= map_q;
        for (int unsigned l = 0; l < NumPaths; l++) begin
          opnd_a_q[l] <= chan_a;
          opnd_b_q[l] <= chan_b;
        end
      end else begin
        opnd_cmd_q   <= issue_cmd;
        opnd_chunk_q <= issue_chunk;
        opnd_final_q <= issue_chunk == issue_chunks - 1'b1;
        opnd_map_q   <= issue_map;
        opnd_a_q     <= mem_a;
        opnd_b_q     <= mem_b;
      end
    end
  end

  // COMPUTE STAGE
  // A forwarded parent is the previous result, split at half its size.
  lane_t                       fwd_b;
  lane_t                       res_d;
  // The forward flag is spent by the compute stage.
  /* verilator lint_off UNUSEDSIGNAL */
  step_cmd_t                   res_cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ChunkCountW-1:0] res_chunk_q;
  logic                        res_final_q;

  always_comb begin
    fwd_b = '0;
    for (int unsigned l = 0; l < NumPaths; l++) begin
      for (int unsigned t = 1; t <= PeLog2; t++) begin
        if (opnd_cmd_q.stage == NLog2W'(t)) begin
          for (int unsigned i = 0; i < NumPe; i++) begin
            if (i + (1 << (t - 1)) < NumPe) fwd_b[l][i] = res_q[l][i+(1<<(t-1))];
          end
        end
      end
    end
  end

  // Partial sums of the chunk being computed.
  logic [NumPaths-1:0][NumPe-1:0] beta_chunk;

  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      beta_chunk[l] = NumPe'(beta_i[l] >> {opnd_chunk_q, PeLog2'(0)});
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NumPaths; l++) begin
      for (int unsigned i = 0; i < NumPe; i++) begin
        llr_t a;
        llr_t b;
        logic u;
        a = opnd_fwd_q ? res_q[l][i] : opnd_a_q[l][i];
        b = opnd_fwd_q ? fwd_b[l][i] : opnd_b_q[l][i];
        u = (opnd_cmd_q.op == StepG) && beta_chunk[l][i];
        case (opnd_cmd_q.op)
          StepF:        res_d[l][i] = llr_f(a, b);
          StepCopyLow:  res_d[l][i] = a;
          StepCopyHigh: res_d[l][i] = b;
          default:      res_d[l][i] = llr_g(a, b, u);
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else if (flush_i) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= opnd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opnd_valid_q) begin
      res_q       <= res_d;
      res_cmd_q   <= opnd_cmd_q;
      res_chunk_q <= opnd_chunk_q;
      res_final_q <= opnd_final_q;
      res_map_q   <= opnd_map_q;
      res_mask_q  <= opnd_mask_q;
    end
  end

  // WRITE STAGE
  assign res_we = res_valid_q;
  assign res_stage = StageW'(res_cmd_q.stage - NLog2W'(1));
  assign res_word = WordW'(res_chunk_q);

  // An injected error lands on the input of an inner tree node, which a later g step reads
  // back. A node's own input is never read from the banks, so it would hide the error.
  assign flip_write = res_we && res_mask_q != '0 && !res_cmd_q.node_alpha &&
      res_cmd_q.op inside {StepF, StepG};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_pending_q <= 1'b0;
      parity_error_o <= 1'b0;
    end else begin
      if (parity_inject_i) flip_pending_q <= 1'b1;
      else if (flip_write) flip_pending_q <= 1'b0;
      parity_error_o <= issue_array && mem_error && !flush_i;
    end
  end

  // RESULT STREAM
  assign res_valid_o      = res_valid_q;
  assign res_o            = res_q;
  assign res_node_alpha_o = res_cmd_q.node_alpha;
  assign res_node_more_o  = res_cmd_q.node_more;
  assign res_node_last_o  = res_cmd_q.node_last && res_final_q;
  assign res_first_o      = res_chunk_q == '0;
  assign res_final_o      = res_final_q;
  assign idle_o           = !issuing_q && !chan_busy && drained;

  // ASSERTIONS
`ifndef SYNTHESIS
  cmd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) cmd_valid_i && !cmd_ready_o
      |=> cmd_valid_i && $stable(
      cmd_i
  ));

  cmd_stage_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |->
      cmd_i.stage != '0 && cmd_i.stage <= n_log2_i);

  forward_small_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && cmd_i.forward |->
      cmd_i.stage <= NLog2W'(PeLog2) && cmd_i.stage != n_log2_i);

  // Array reads use a stage that the table holds.
  read_mapped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_array |->
      32'(issue_cmd.stage) < NumStages);

  one_operand_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {issue_array, opnd_fwd_load, chan_opnd}
  ));

  parity_checked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) issue_array && mem_error
      |=> parity_error_o);
`endif

endmodule
