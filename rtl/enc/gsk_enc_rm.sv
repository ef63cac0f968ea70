// Rate matcher: sub-block interleaving, bit selection and coded-bit interleaving into the output buffer.
module gsk_enc_rm #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type job_t = gsk_host_pkg::gsk_enc_job_t,
    localparam int unsigned NMax = gsk_pkg::cfg_n_max(Cfg),
    localparam int unsigned NumRings = 2,
    localparam int unsigned StampW = 32,
    localparam int unsigned StatusW = gsk_enc_pkg::StatusW,
    localparam int unsigned WordW = gsk_pkg::CwDataW,
    localparam int unsigned HalfWords = gsk_pkg::MaxEncE / WordW,
    localparam int unsigned BufAddrW = $clog2(2 * HalfWords)
) (
    input logic clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NumRings-1:0] ring_abort_i,

    // coded job from the front end
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  job_t               in_job_i,
    input  logic [StatusW-1:0] in_status_i,
    input  logic [ StampW-1:0] in_start_i,
    input  logic [   NMax-1:0] in_x_i,

    // output buffer writes
    output logic                wr_en_o,
    output logic [BufAddrW-1:0] wr_addr_o,
    output logic [   WordW-1:0] wr_data_o,

    // packet towards the streamer, and buffer halves it has finished with
    output logic               pkt_valid_o,
    input  logic               pkt_ready_i,
    output job_t               pkt_job_o,
    output logic [StatusW-1:0] pkt_status_o,
    output logic [ StampW-1:0] pkt_start_o,
    output logic               pkt_half_o,
    input  logic               release_i,
    input  logic               release_half_i
);

  import gsk_pkg::*;

  localparam int unsigned NMaxLog2 = Cfg.NMaxLog2;
  localparam int unsigned BlockLog2Min = 5;
  localparam int unsigned PosW = NMaxLog2;
  localparam int unsigned WordLog2 = $clog2(WordW);
  localparam int unsigned NumYWords = NMax / WordW;
  localparam int unsigned YWordW = $clog2(NumYWords);
  localparam int unsigned WordCountW = $clog2(HalfWords + 1);
  localparam int unsigned TriMax = 128;  // T(T + 1)/2 >= 8,192
  localparam int unsigned TriW = $clog2(TriMax + 1);
  localparam int unsigned Lanes = 16;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned IdxW = EncEW + 1;
  localparam int unsigned FillW = WordLog2 + 1;

  typedef enum logic [2:0] {
    StIdle,
    StLoad,
    StRotate,
    StTriangle,
    StDrain,
    StFlush,
    StPass
  } state_e;

  // JOB
  state_e                  state_q;
  job_t                    job_q;
  logic   [   StatusW-1:0] status_q;
  logic   [    StampW-1:0] start_q;
  logic                    half_q;
  logic   [           1:0] busy_q;  // buffer halves held by a packet
  logic                    aborting;
  logic   [        PosW:0] n_value;
  logic   [      PosW-1:0] n_mask;
  logic   [      PosW-1:0] offset;
  logic   [WordCountW-1:0] words;

  assign in_ready_o = (state_q == StIdle) && !busy_q[half_q];
  assign aborting   = ring_abort_i[job_q.ring] && (state_q != StIdle) && (state_q != StPass);
  assign n_value    = (PosW + 1)'(1) << job_q.n_log2;
  assign n_mask     = PosW'(n_value - 1'b1);
  assign words      = WordCountW'((32'(job_q.e) + WordW - 1) / WordW);

  // Puncturing drops the first N - E bits of the interleaved codeword.
  assign offset     = (job_q.mode == RmPuncture) ? PosW'(n_value - (PosW + 1)'(job_q.e)) : '0;

  // SUB-BLOCK INTERLEAVING
  // y_k = x_J(k) with J(k) = P(floor(32k/N)) N/32 + (k mod N/32), TS 38.212 section 5.4.1.1.
  function automatic int unsigned subblock_index(int unsigned k, int unsigned n_log2);
    int unsigned block_log2;
    block_log2 = n_log2 - BlockLog2Min;
    return (int'(gsk_tables_pkg::SubblockPattern[k>>block_log2]) << block_log2)
        | (k & ((1 << block_log2) - 1));
  endfunction

  logic [NMax-1:0] y_q;
  logic [NMax-1:0] y_load;

  always_comb begin
    y_load = '0;
    for (int unsigned n_log2 = BlockLog2Min; n_log2 <= NMaxLog2; n_log2++) begin
      if (in_job_i.n_log2 == NLog2W'(n_log2)) begin
        for (int unsigned k = 0; k < (1 << n_log2); k++) begin
          y_load[k] = in_x_i[subblock_index(k, n_log2)];
        end
      end
    end
  end

  // BIT SELECTION, ONE WORD A CYCLE
  // Output word w holds e_64w to e_64w+63 = y_(k0) onwards, k0 = (64w + offset) mod N.
  logic [NumYWords-1:0][WordW-1:0] y_words;
  logic [PosW-1:0] k0_q;
  logic [WordCountW-1:0] word_q;
  logic [WordW-1:0] rotate_word;
  logic [WordW-1:0] last_mask;

  always_comb begin
    logic [YWordW-1:0] low_index;
    logic [YWordW-1:0] high_index;
    y_words = y_q;
    if (job_q.n_log2 == NLog2W'(BlockLog2Min)) begin
      y_words[0] = {y_q[WordW/2-1:0], y_q[WordW/2-1:0]};
    end
    low_index   = YWordW'(k0_q >> WordLog2);
    high_index  = (low_index + 1'b1) & YWordW'(n_mask >> WordLog2);
    rotate_word = WordW'({y_words[high_index], y_words[low_index]} >> k0_q[WordLog2-1:0]);
  end

  always_comb begin
    last_mask = '1;
    if (job_q.e[WordLog2-1:0] != '0) last_mask = ~(WordW'('1) << job_q.e[WordLog2-1:0]);
  end

  // CODED-BIT INTERLEAVING
  // The triangle of TS 38.212 section 5.4.1.3 is read column by column. Row i of column j holds
  // e at row-major index i T - i(i - 1)/2 + j, and the cells in use form a prefix of every
  // column, so each cycle takes up to 16 rows of one column.
  function automatic logic [TriW-1:0] triangle_size(logic [EncEW-1:0] e);
    logic [TriW-1:0] size;
    size = TriW'(TriMax);
    for (int t = TriMax; t >= 1; t--) begin
      if (32'(e) <= (t * (t + 1)) / 2) size = TriW'(t);
    end
    return size;
  endfunction

  logic [TriW-1:0] tri_size_q;
  logic [TriW-1:0] column_q;
  logic [TriW-1:0] gap_q;  // T - i0, the step to the next row
  logic [TriW-1:0] rows_left_q;  // rows of the column from i0 on
  logic [IdxW-1:0] index_q;  // row-major index of row i0
  logic [IdxW-1:0] index_next;
  logic column_goes_on;
  logic last_column;

  assign index_next = index_q + (IdxW'(gap_q) << LaneW) - IdxW'(Lanes * (Lanes - 1) / 2);
  assign column_goes_on = (rows_left_q > TriW'(Lanes)) && (index_next < IdxW'(job_q.e));
  assign last_column = column_q == tri_size_q - 1'b1;

  // lane indices
  logic lane_valid_q;
  logic [Lanes-1:0] lane_take_q;
  logic [Lanes-1:0][PosW-1:0] lane_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lane_valid_q <= 1'b0;
    else lane_valid_q <= (state_q == StTriangle) && !aborting;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Lanes; t++) begin
      logic [IdxW-1:0] index;
      index = index_q + IdxW'(t) * IdxW'(gap_q) - IdxW'(t * (t - 1) / 2);
      lane_take_q[t] <= (TriW'(t) < rows_left_q) && (index < IdxW'(job_q.e));
      lane_pos_q[t]  <= PosW'(index + IdxW'(offset)) & n_mask;
    end
  end

  // lane bits
  logic bits_valid_q;
  logic [Lanes-1:0] bits_q;
  logic [LaneW:0] bits_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bits_valid_q <= 1'b0;
    else bits_valid_q <= lane_valid_q && !aborting;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < Lanes; t++) bits_q[t] <= lane_take_q[t] && y_q[lane_pos_q[t]];
    bits_count_q <= (LaneW + 1)'($countones(lane_take_q));
  end

  // gearbox
  logic [2*WordW-1:0] gear_q;
  logic [FillW-1:0] fill_q;
  logic [2*WordW-1:0] gear_next;
  logic [FillW:0] fill_next;
  logic gear_full;

  assign gear_next = gear_q | ((2 * WordW)'(bits_q) << fill_q);
  assign fill_next = (FillW + 1)'(fill_q) + (FillW + 1)'(bits_count_q);
  assign gear_full = bits_valid_q && (fill_next >= (FillW + 1)'(WordW));

  // BUFFER WRITES
  // An abort only drops the write enable. The data select leaves it out, so the abort input
  // reaches no data pin of the buffer.
  always_comb begin
    wr_en_o   = 1'b0;
    wr_data_o = rotate_word;
    if (state_q == StRotate) begin
      wr_en_o = 1'b1;
      if (word_q == words - 1'b1) wr_data_o = rotate_word & last_mask;
    end else if (gear_full) begin
      wr_en_o   = 1'b1;
      wr_data_o = gear_next[WordW-1:0];
    end else if (state_q == StFlush && fill_q != '0) begin
      wr_en_o   = 1'b1;
      wr_data_o = gear_q[WordW-1:0];
    end
    if (aborting) wr_en_o = 1'b0;
  end

  assign wr_addr_o = {half_q, word_q[BufAddrW-2:0]};

  // SEQUENCE
  logic pass_half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      job_q       <= '0;
      status_q    <= '0;
      start_q     <= '0;
      half_q      <= 1'b0;
      k0_q        <= '0;
      word_q      <= '0;
      tri_size_q  <= '0;
      column_q    <= '0;
      gap_q       <= '0;
      rows_left_q <= '0;
      index_q     <= '0;
      gear_q      <= '0;
      fill_q      <= '0;
    end else begin
      if (wr_en_o) word_q <= word_q + 1'b1;
      if (gear_full && !aborting) begin
        gear_q <= gear_next >> WordW;
        fill_q <= FillW'(fill_next - (FillW + 1)'(WordW));
      end else if (bits_valid_q && !aborting) begin
        gear_q <= gear_next;
        fill_q <= FillW'(fill_next);
      end

      unique case (state_q)
        StIdle: begin
          if (in_valid_i && in_ready_o) begin
            job_q    <= in_job_i;
            status_q <= in_status_i;
            start_q  <= in_start_i;
            state_q  <= (in_status_i == gsk_host_pkg::StOk) ? StLoad : StPass;
          end
        end
        StLoad: begin
          k0_q        <= offset;
          word_q      <= '0;
          tri_size_q  <= triangle_size(job_q.e);
          column_q    <= '0;
          gap_q       <= triangle_size(job_q.e);
          rows_left_q <= triangle_size(job_q.e);
          index_q     <= '0;
          gear_q      <= '0;
          fill_q      <= '0;
          state_q     <= job_q.bit_interleave ? StTriangle : StRotate;
        end
        StRotate: begin
          k0_q <= (k0_q + PosW'(WordW)) & n_mask;
          if (word_q == words - 1'b1) state_q <= StPass;
        end
        StTriangle: begin
          if (column_goes_on) begin
            index_q     <= index_next;
            gap_q       <= gap_q - TriW'(Lanes);
            rows_left_q <= rows_left_q - TriW'(Lanes);
          end else begin
            column_q    <= column_q + 1'b1;
            index_q     <= IdxW'(column_q) + 1'b1;
            gap_q       <= tri_size_q;
            rows_left_q <= tri_size_q - column_q - 1'b1;
            if (last_column) state_q <= StDrain;
          end
        end
        StDrain: begin
          if (!lane_valid_q && !bits_valid_q) state_q <= StFlush;
        end
        StFlush: begin
          state_q <= StPass;
        end
        default: begin
          if (pkt_ready_i) state_q <= StIdle;
        end
      endcase

      if (aborting) begin
        status_q <= gsk_host_pkg::ErrJobAborted;
        state_q  <= StPass;
      end
      if (state_q == StPass && pkt_ready_i && pass_half) half_q <= !half_q;
    end
  end

  // The codeword register is datapath state with no reset.
  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) y_q <= y_load;
  end

  // BUFFER HALVES
  assign pass_half = status_q == gsk_host_pkg::StOk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int unsigned half = 0; half < 2; half++) begin
        if (state_q == StPass && pkt_ready_i && pass_half && half_q == half[0])
          busy_q[half] <= 1'b1;
        else if (release_i && release_half_i == half[0]) busy_q[half] <= 1'b0;
      end
    end
  end

  assign pkt_valid_o  = state_q == StPass;
  assign pkt_job_o    = job_q;
  assign pkt_status_o = status_q;
  assign pkt_start_o  = start_q;
  assign pkt_half_o   = half_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  whole_packet_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StPass && pkt_valid_o && status_q == gsk_host_pkg::StOk && !$past(
      aborting
  ) && $past(
      state_q
  ) != StPass |-> word_q == words);

  write_in_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_en_o |-> 32'(word_q) < HalfWords && !busy_q[half_q]);

  release_busy_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> busy_q[release_half_i]);

  pkt_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkt_valid_o && !pkt_ready_i |=> pkt_valid_o && $stable(
      pkt_job_o
  ) && $stable(
      pkt_half_o
  ));
`endif

endmodule
