// Marks CRC leaves, classifies the decoding tree and emits the node list in decoding order.
module gsk_plan_nodes #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type node_t = gsk_pkg::gsk_node_t
) (
    input  logic                                clk_i,
    // Assertions sample the reset synchronously in their disable condition.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                start_i,
    input  logic  [        gsk_pkg::NLog2W-1:0] n_log2_i,
    input  logic  [gsk_pkg::cfg_n_max(Cfg)-1:0] info_i,
    input  logic  [          gsk_pkg::MaxK-1:0] rank_crc_i,
    output logic                                node_valid_o,
    input  logic                                node_ready_i,
    output node_t                               node_o,
    output logic  [     gsk_pkg::NodeAddrW-1:0] node_index_o,
    output logic                                done_o,
    output logic  [       gsk_pkg::NodeAddrW:0] num_nodes_o,
    output logic                                overflow_o
);

  import gsk_pkg::*;

  localparam int unsigned NMax = cfg_n_max(Cfg);
  localparam int unsigned NMaxLog2 = Cfg.NMaxLog2;
  localparam int unsigned LeafW = NMaxLog2 + 1;
  localparam int unsigned ChunkW = 32;
  localparam int unsigned ChunkLog2 = $clog2(ChunkW);
  localparam int unsigned Chunks = NMax / ChunkW;
  localparam int unsigned ChunkIdxW = (Chunks > 1) ? $clog2(Chunks) : 1;
  localparam int unsigned RankWinW = MaxK + ChunkW;

  // CRC LEAVES
  // Information leaves in increasing u order take ranks 0..K-1, 32 leaves a cycle.
  logic crc_busy_q;
  logic [ChunkIdxW-1:0] chunk_q;
  logic [ChunkIdxW-1:0] last_chunk;
  logic bits_valid_q;
  logic bits_last_q;
  logic [ChunkIdxW-1:0] bits_chunk_q;
  logic [ChunkW-1:0] bits_q;
  logic count_valid_q;
  logic count_last_q;
  logic [ChunkIdxW-1:0] count_chunk_q;
  logic [ChunkW-1:0] count_bits_q;
  logic [ChunkW-1:0][ChunkLog2:0] count_below_q;
  logic [ChunkLog2:0] count_total_q;
  logic [RankWinW-1:0] rank_window_q;
  logic [NMax-1:0] crc_q;
  logic classify_q;

  assign last_chunk = ChunkIdxW'((NMax >> ChunkLog2) - 1) >> (NLog2W'(NMaxLog2) - n_log2_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_busy_q <= 1'b0;
      chunk_q <= '0;
      bits_valid_q <= 1'b0;
      bits_last_q <= 1'b0;
      count_valid_q <= 1'b0;
      count_last_q <= 1'b0;
      classify_q <= 1'b0;
    end else begin
      bits_valid_q <= crc_busy_q;
      bits_last_q <= crc_busy_q && chunk_q == last_chunk;
      count_valid_q <= bits_valid_q;
      count_last_q <= bits_valid_q && bits_last_q;
      classify_q <= count_valid_q && count_last_q;
      if (start_i) begin
        crc_busy_q <= 1'b1;
        chunk_q <= '0;
      end else if (crc_busy_q) begin
        chunk_q <= chunk_q + 1'b1;
        if (chunk_q == last_chunk) crc_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    bits_chunk_q <= chunk_q;
    bits_q <= info_i[chunk_q*ChunkW+:ChunkW];
  end

  // Ranks within the chunk, registered ahead of the CRC flags
  logic [ChunkW-1:0][ChunkLog2:0] below;
  logic [ChunkLog2:0] chunk_info;

  gsk_prefix_count #(
      .Width (ChunkW),
      .CountW(ChunkLog2 + 1)
  ) u_rank (
      .bits_i (bits_q),
      .below_o(below),
      .total_o(chunk_info)
  );

  always_ff @(posedge clk_i) begin
    count_chunk_q <= bits_chunk_q;
    count_bits_q  <= bits_q;
    count_below_q <= below;
    count_total_q <= chunk_info;
  end

  logic [ChunkW-1:0] chunk_crc;
  logic [ChunkW-1:0] window;

  assign window = rank_window_q[ChunkW-1:0];

  always_comb begin
    for (int unsigned leaf = 0; leaf < ChunkW; leaf++) begin
      chunk_crc[leaf] = count_bits_q[leaf] && window[ChunkLog2'(count_below_q[leaf])];
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) rank_window_q <= RankWinW'(rank_crc_i);
    else if (count_valid_q) rank_window_q <= rank_window_q >> count_total_q;
    if (count_valid_q) crc_q[count_chunk_q*ChunkW+:ChunkW] <= chunk_crc;
  end

  // CLASSIFICATION
  // Level s holds the nodes of size 2^s. A node is kept when it is rate-0 or REP, or, at size
  // 2 or 4, rate-1 or SPC without a CRC leaf. Leaves are always kept.
  logic emit_q;
  logic [NMax-1:0] node_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) emit_q <= 1'b0;
    else emit_q <= classify_q;
  end

  for (genvar level = 0; level <= NMaxLog2; level++) begin : g_level
    localparam int unsigned Nodes = NMax >> level;
    /* verilator lint_off UNUSEDSIGNAL */
    // The root feeds no parent, a left child's rate-0/REP flag is never read and leaves are
    // always kept.
    logic [Nodes-1:0] frozen_all;  // every leaf frozen
    logic [Nodes-1:0] rate0_rep;
    logic [Nodes-1:0] payload_all;  // every leaf a payload bit
    logic [Nodes-1:0] kept_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [Nodes-1:0] covered;
    logic [Nodes-1:0] emitted;

    if (level == 0) begin : g_leaf
      assign frozen_all = ~info_i;
      assign rate0_rep = '1;
      assign payload_all = info_i & ~crc_q;
      assign kept_q = '1;
    end else begin : g_node
      logic [Nodes-1:0] kept;
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        assign frozen_all[node] = g_level[level-1].frozen_all[2*node] &&
            g_level[level-1].frozen_all[2*node+1];
        assign rate0_rep[node] = g_level[level-1].frozen_all[2*node] &&
            g_level[level-1].rate0_rep[2*node+1];
        assign payload_all[node] = g_level[level-1].payload_all[2*node] &&
            g_level[level-1].payload_all[2*node+1];
        if (level == 1) begin : g_pair
          assign kept[node] = rate0_rep[node] || payload_all[node];
        end else if (level == 2) begin : g_quad
          assign kept[node] = rate0_rep[node] || payload_all[node] ||
              (g_level[0].frozen_all[4*node] && g_level[0].payload_all[4*node+1] &&
               g_level[1].payload_all[2*node+1]);
        end else begin : g_large
          assign kept[node] = rate0_rep[node];
        end
      end
      always_ff @(posedge clk_i) begin
        if (classify_q) kept_q <= kept;
      end
    end

    // A kept node is emitted when no ancestor up to the root is kept
    for (genvar node = 0; node < Nodes; node++) begin : g_emit
      if (level == NMaxLog2) begin : g_top
        assign covered[node] = 1'b0;
      end else begin : g_below
        assign covered[node] = g_level[level+1].covered[node/2] || g_level[level+1].emitted[node/2];
      end
      if (level == 0) begin : g_leaf_emit
        assign emitted[node] = !covered[node];
      end else begin : g_node_emit
        assign emitted[node] = (n_log2_i >= NLog2W'(level)) && kept_q[node] && !covered[node];
      end
    end
  end

  for (genvar leaf = 0; leaf < NMax; leaf++) begin : g_start
    logic [NMaxLog2:0] starts;
    for (genvar level = 0; level <= NMaxLog2; level++) begin : g_level_start
      if (leaf % (1 << level) == 0) begin : g_aligned
        assign starts[level] = g_level[level].emitted[leaf>>level];
      end else begin : g_inside
        assign starts[level] = 1'b0;
      end
    end
    assign node_start[leaf] = (|starts) && int'(n_log2_i) >= $clog2(leaf + 1);
  end

  // NODE STREAM
  logic scan_valid;
  logic scan_ready;
  logic [NMaxLog2-1:0] scan_index;
  logic scan_last;
  logic scan_busy;

  gsk_plan_scan #(
      .Width (NMax),
      .GroupW(16),
      .IndexW(NMaxLog2)
  ) u_scan (
      .clk_i,
      .rst_ni,
      .load_i (emit_q),
      .mask_i (node_start),
      .valid_o(scan_valid),
      .ready_i(scan_ready),
      .index_o(scan_index),
      .last_o (scan_last),
      .busy_o (scan_busy)
  );

  logic advance;
  logic out_valid_q;

  assign advance = !out_valid_q || node_ready_i;

  // Node bounds from two successive starts
  logic pending_q;
  logic flush_q;
  logic [LeafW-1:0] pending_start_q;
  logic span_valid_q;
  logic span_last_q;
  logic [LeafW-1:0] span_start_q;
  logic [LeafW-1:0] span_end_q;

  assign scan_ready = advance && !flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      flush_q <= 1'b0;
      span_valid_q <= 1'b0;
      span_last_q <= 1'b0;
    end else if (emit_q) begin
      pending_q <= 1'b0;
      flush_q <= 1'b0;
      span_valid_q <= 1'b0;
    end else if (advance) begin
      span_valid_q <= 1'b0;
      if (flush_q) begin
        span_valid_q <= 1'b1;
        span_last_q <= 1'b1;
        pending_q <= 1'b0;
        flush_q <= 1'b0;
      end else if (scan_valid) begin
        span_valid_q <= pending_q;
        span_last_q <= 1'b0;
        pending_q <= 1'b1;
        flush_q <= scan_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (flush_q) begin
        span_start_q <= pending_start_q;
        span_end_q   <= LeafW'(1) << n_log2_i;
      end else if (scan_valid) begin
        span_start_q <= pending_start_q;
        span_end_q <= LeafW'(scan_index);
        pending_start_q <= LeafW'(scan_index);
      end
    end
  end

  // Leaf types at the node edges
  logic look_valid_q;
  logic look_last_q;
  logic [LeafW-1:0] look_start_q;
  logic [LeafW-1:0] look_size_q;
  logic look_first_info_q;
  logic look_second_info_q;
  logic look_end_info_q;
  logic look_end_crc_q;
  logic [LeafW-1:0] span_size;
  logic [NMaxLog2-1:0] first_leaf;
  logic [NMaxLog2-1:0] second_leaf;
  logic [NMaxLog2-1:0] end_leaf;

  assign span_size = span_end_q - span_start_q;
  assign first_leaf = span_start_q[NMaxLog2-1:0];
  assign second_leaf = first_leaf + 1'b1;
  assign end_leaf = NMaxLog2'(span_end_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
      look_last_q  <= 1'b0;
    end else if (emit_q) begin
      look_valid_q <= 1'b0;
    end else if (advance) begin
      look_valid_q <= span_valid_q;
      look_last_q  <= span_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      look_start_q <= span_start_q;
      look_size_q <= span_size;
      look_first_info_q <= info_i[first_leaf];
      look_second_info_q <= info_i[second_leaf];
      look_end_info_q <= info_i[end_leaf];
      look_end_crc_q <= crc_q[end_leaf];
    end
  end

  // Node kind and counts
  logic [NLog2W-1:0] size_log2;
  gsk_node_kind_e kind;
  logic [KW-1:0] info_bits;
  logic [KW-1:0] info_count_q;
  logic [NodeAddrW:0] node_count_q;
  logic overflow_q;
  logic done_q;
  node_t out_q;
  logic [NodeAddrW-1:0] out_index_q;

  always_comb begin
    size_log2 = '0;
    for (int unsigned level = 0; level <= NMaxLog2; level++) begin
      if (look_size_q[level]) size_log2 = NLog2W'(level);
    end
    if (look_size_q == LeafW'(1)) begin
      kind = look_end_info_q ? (look_end_crc_q ? NodeCrc : NodeInfo) : NodeRate0;
      info_bits = KW'(look_end_info_q);
    end else if (!look_end_info_q) begin
      kind = NodeRate0;
      info_bits = '0;
    end else if (look_first_info_q) begin
      kind = NodeRate1;
      info_bits = KW'(look_size_q);
    end else if (look_size_q == LeafW'(4) && look_second_info_q) begin
      kind = NodeSpc;
      info_bits = KW'(3);
    end else begin
      kind = NodeRep;
      info_bits = KW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      info_count_q <= '0;
      node_count_q <= '0;
      overflow_q <= 1'b0;
      done_q <= 1'b0;
    end else if (start_i) begin
      out_valid_q <= 1'b0;
      info_count_q <= '0;
      node_count_q <= '0;
      overflow_q <= 1'b0;
      done_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= 1'b0;
      if (look_valid_q) begin
        info_count_q <= info_count_q + info_bits;
        node_count_q <= node_count_q + 1'b1;
        if (node_count_q >= (NodeAddrW + 1)'(MaxNodes)) overflow_q <= 1'b1;
        else out_valid_q <= 1'b1;
        if (look_last_q) done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && look_valid_q) begin
      out_q <= '0;
      out_q.kind <= kind;
      out_q.rep_crc <= kind == NodeRep && look_end_crc_q;
      out_q.size_log2 <= size_log2;
      out_q.leaf <= (NIndexW - 1)'(look_start_q);
      out_q.info <= info_count_q;
      out_q.last <= look_last_q;
      out_index_q <= NodeAddrW'(node_count_q);
    end
  end

  assign node_valid_o = out_valid_q;
  assign node_o = out_q;
  assign node_index_o = out_index_q;
  assign done_o = done_q && !out_valid_q;
  assign num_nodes_o = node_count_q;
  assign overflow_o = overflow_q;

`ifndef SYNTHESIS
  power_of_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) look_valid_q |-> $onehot(look_size_q));
  aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      look_valid_q |-> (look_start_q & (look_size_q - 1'b1)) == '0);
  small_rate1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      look_valid_q && kind inside {NodeRate1, NodeSpc} |-> look_size_q inside {2, 4});
  within_max_nodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overflow_q);
  hold_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && !node_ready_i && !start_i |=> out_valid_q && $stable(
      out_q
  ));
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_q |-> !scan_busy);
`endif

endmodule
