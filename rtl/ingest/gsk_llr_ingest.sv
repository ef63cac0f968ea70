// LLR stream front end of the candidate buffer.
module gsk_llr_ingest #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter int unsigned BeatCountW = 8,
    localparam int unsigned AddrW = gsk_pkg::cfg_buf_addr_w(Cfg),
    localparam int unsigned Slots = gsk_pkg::cfg_cce_slots(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    // LLR stream
    input logic s_axis_llr_tvalid_i,
    output logic s_axis_llr_tready_o,
    input logic [gsk_pkg::AxiDataW-1:0] s_axis_llr_tdata_i,
    input logic [gsk_pkg::AxiStrbW-1:0] s_axis_llr_tkeep_i,
    input logic s_axis_llr_tlast_i,
    input gsk_pkg::gsk_llr_user_t s_axis_llr_tuser_i,
    // regions and occasions
    input gsk_pkg::gsk_region_cfg_t region_cfg_i[gsk_pkg::NumRegions],
    input logic [gsk_pkg::NumRegions-1:0] region_legal_i,  // registered, overlap included
    input logic [gsk_pkg::OccTagW-1:0] occasion_tag_i[gsk_pkg::NumRegions],  // counter bits [3:0]
    input logic [gsk_pkg::NumRegions-1:0] occasion_step_i,  // counter moves at this edge
    output logic [Slots-1:0] slot_valid_o,
    // array writes
    input logic fill_done_i,
    output logic wr_valid_o,
    input logic wr_ready_i,
    output logic [AddrW-1:0] wr_addr_o,
    output logic [gsk_pkg::BufDataW-1:0] wr_data_o,
    output logic wr_commit_o,
    input logic commit_done_i,
    // events
    output logic malformed_o,
    output logic [gsk_pkg::RegionW-1:0] malformed_region_o,
    output logic [gsk_pkg::CceW-1:0] malformed_cce_o,
    output logic [3:0] malformed_reason_o,  // {range, tag, keep, count}
    output logic stale_o,
    output logic [gsk_pkg::RegionW-1:0] stale_region_o,
    output gsk_pkg::gsk_llr_user_t event_user_o,  // tuser of the first beat
    output logic [BeatCountW-1:0] event_beats_o  // beats up to tlast, saturating
);

  import gsk_pkg::*;

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned BeatW = 4;  // counts past the seventh beat to catch extra beats
  localparam logic [BeatW-1:0] LastBeat = BeatW'(BeatsPerCce - 1);
  localparam logic [BeatW-1:0] ExtraBeat = BeatW'(BeatsPerCce);
  localparam int unsigned LastBeatLanes = LlrPerCce - (BeatsPerCce - 1) * LlrPerBeat;
  localparam logic [AxiStrbW-1:0] FullKeep = '1;
  localparam logic [AxiStrbW-1:0] LastKeep = AxiStrbW'((1 << LastBeatLanes) - 1);
  localparam logic signed [InLlrW-1:0] SatHigh = InLlrW'(ChanLlrMax);
  localparam logic signed [InLlrW-1:0] SatLow = -InLlrW'(ChanLlrMax);

  // Reason bits of a malformed CCE
  localparam int unsigned ReasonCount = 0;
  localparam int unsigned ReasonKeep = 1;
  localparam int unsigned ReasonTag = 2;
  localparam int unsigned ReasonRange = 3;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] keep;
    logic                last;
    gsk_llr_user_t       user;
  } beat_t;

  typedef struct packed {
    logic [AddrW-1:0]    addr;
    logic [BufDataW-1:0] data;
    logic                commit;
  } write_t;

  // STATE
  logic mid_q;  // inside a CCE, past its first beat
  logic [BeatW-1:0] beat_q;  // index of the next beat
  gsk_llr_user_t cce_user_q;
  logic [SlotW-1:0] slot_q;
  logic writing_q;
  logic stale_q;
  logic [3:0] bad_q;
  logic [Slots-1:0] claimed_q;
  logic [RegionW-1:0] slot_region_q[Slots];
  logic pending_q;
  logic [SlotW-1:0] pending_slot_q;
  logic [BeatCountW-1:0] beat_count_q;  // beats taken before this one
  logic beat_valid;

  // REGION SLOT RANGES
  // The slot range of every region is copied into flops, so no path runs from the register file
  // through the first-beat checks to the event outputs in one cycle. A region write reaches the
  // checks one cycle later. An illegal region gets an empty range, so every CCE of it is
  // malformed whatever its tag.
  // The legal flag is registered by the host and lags the slot fields by one cycle. The range is
  // still clipped at the buffer end, so a region moved past it names no slot in that cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  gsk_region_cfg_t region_cfg[NumRegions];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CceW-1:0] region_base_d[NumRegions];
  logic [CceW:0] region_limit_d[NumRegions];
  logic [CceW-1:0] region_base_q[NumRegions];
  logic [CceW:0] region_limit_q[NumRegions];  // CCE indices below it are in range
  logic [CceW:0] slots_past_base[NumRegions];
  logic range_change;

  assign region_cfg = region_cfg_i;

  always_comb begin
    range_change = 1'b0;
    for (int unsigned r = 0; r < NumRegions; r++) begin
      if ((CceW + 1)'(region_cfg[r].base_slot) >= (CceW + 1)'(Slots)) slots_past_base[r] = '0;
      else slots_past_base[r] = (CceW + 1)'(Slots) - (CceW + 1)'(region_cfg[r].base_slot);

      region_base_d[r] = region_cfg[r].base_slot;
      if (!region_legal_i[r]) begin
        region_limit_d[r] = '0;
      end else if ((CceW + 1)'(region_cfg[r].cce_count) < slots_past_base[r]) begin
        region_limit_d[r] = (CceW + 1)'(region_cfg[r].cce_count);
      end else begin
        region_limit_d[r] = slots_past_base[r];
      end

      if ((region_base_d[r] != region_base_q[r]) || (region_limit_d[r] != region_limit_q[r])) begin
        range_change = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_base_q  <= '{default: '0};
      region_limit_q <= '{default: '0};
    end else begin
      region_base_q  <= region_base_d;
      region_limit_q <= region_limit_d;
    end
  end

  // FIRST-BEAT GATE
  // The hold-off is decided before a first beat is taken. A slot lookup between tuser and tready
  // would not fit the cycle, so a first beat passes at once only when its tag is current and its
  // CCE index lies above every index taken in the occasion. Any other first beat waits a cycle in
  // the peek register and is looked up once the input slice is empty.
  // Each region's mark is compared with the port's CCE index in 2-bit digits, side by side for
  // every region, and the region field then selects a result. The steps of the compare are kept
  // as nets so that synthesis does not fold them back into one 8-bit ripple compare behind a
  // long select, which is smaller but misses the budget between tuser and tready.
  localparam int unsigned Digits = 4;

  gsk_llr_user_t port_user;
  logic port_valid;
  logic port_take;
  logic port_mid_q;  // inside a CCE at the port
  logic [CceW-1:0] mark_q[NumRegions];  // highest CCE taken this occasion
  logic [NumRegions-1:0] marked_q;
  logic unsafe_q;  // a region moved while a slot was in use
  (* keep *) logic [NumRegions-1:0][Digits-1:0] digit_above;
  (* keep *) logic [NumRegions-1:0][Digits-1:0] digit_equal;
  (* keep *) logic [NumRegions-1:0][1:0] half_above;  // {upper, lower} half of the index
  (* keep *) logic [NumRegions-1:0] upper_equal;
  (* keep *) logic [NumRegions-1:0] above_mark;
  logic [NumRegions-1:0] region_match;
  logic [NumRegions-1:0] tag_match;
  (* keep *) logic [NumRegions-1:0] fast_open;
  (* keep *) logic [NumRegions-1:0] fast_hit;
  logic fast_match;
  (* keep *) logic open_gate;
  logic fast_gate;
  logic peek_valid_q;
  gsk_llr_user_t peek_user_q;
  logic [SlotW-1:0] peek_slot;
  logic [OccTagW-1:0] peek_diff;
  logic peek_current;
  logic peek_newer;
  logic peek_in_range;
  logic peek_hold;
  logic drained;
  logic slow_pass;
  logic resync;
  logic reserve;

  assign port_user  = s_axis_llr_tuser_i;
  assign port_valid = s_axis_llr_tvalid_i && fill_done_i;

  // Fast path
  always_comb begin
    for (int unsigned r = 0; r < NumRegions; r++) begin
      for (int unsigned d = 0; d < Digits; d++) begin
        digit_above[r][d] = (port_user.cce[2*d+:2] > mark_q[r][2*d+:2]);
        digit_equal[r][d] = (port_user.cce[2*d+:2] == mark_q[r][2*d+:2]);
      end
      half_above[r][0] = digit_above[r][1] || (digit_equal[r][1] && digit_above[r][0]);
      half_above[r][1] = digit_above[r][3] || (digit_equal[r][3] && digit_above[r][2]);
      upper_equal[r] = digit_equal[r][3] && digit_equal[r][2];
      above_mark[r] = !marked_q[r] || half_above[r][1] || (upper_equal[r] && half_above[r][0]);

      region_match[r] = (port_user.region == RegionW'(r));
      tag_match[r] = (port_user.occasion == occasion_tag_i[r]);
      fast_open[r] = region_match[r] && tag_match[r] && fast_gate;
      fast_hit[r] = fast_open[r] && above_mark[r];
    end
  end

  assign fast_match = |(region_match & tag_match & above_mark);

  // Looked-up path
  assign peek_slot = SlotW'(region_base_q[peek_user_q.region] + peek_user_q.cce);
  assign peek_diff = peek_user_q.occasion - occasion_tag_i[peek_user_q.region];
  assign peek_current = (peek_diff == '0);
  assign peek_newer = !peek_diff[OccTagW-1] && !peek_current;
  assign peek_in_range = (CceW + 1)'(peek_user_q.cce) < region_limit_q[peek_user_q.region];
  assign peek_hold = peek_in_range && (peek_newer || (peek_current && claimed_q[peek_slot]));
  assign drained = !beat_valid;
  assign slow_pass = peek_valid_q && drained && !peek_hold;

  assign port_take = port_valid && s_axis_llr_tready_o;

  // The marks are cleared whenever no slot is valid and no CCE is inside the ingest, which also
  // ends the slow mode that a region write with slots in use starts.
  assign resync = (claimed_q == '0) && !beat_valid && !port_mid_q;
  assign reserve = port_take && !port_mid_q && fast_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_mid_q   <= 1'b0;
      peek_valid_q <= 1'b0;
      peek_user_q  <= '0;
      mark_q       <= '{default: '0};
      marked_q     <= '0;
      unsafe_q     <= 1'b0;
    end else begin
      if (port_take) port_mid_q <= !s_axis_llr_tlast_i;
      peek_valid_q <= port_valid && !port_mid_q && !port_take;
      if (port_valid && !port_mid_q) peek_user_q <= port_user;

      if (resync) begin
        marked_q <= '0;
        unsafe_q <= 1'b0;
      end else if (range_change) begin
        unsafe_q <= 1'b1;
      end

      if (reserve) begin
        mark_q[port_user.region]   <= port_user.cce;
        marked_q[port_user.region] <= 1'b1;
      end

      for (int unsigned r = 0; r < NumRegions; r++) begin
        if (occasion_step_i[r]) marked_q[r] <= 1'b0;
      end
    end
  end

  // INPUT SLICE
  beat_t in_beat;
  beat_t beat;
  logic  slice_ready;
  logic  accept;

  assign in_beat = '{
          data: s_axis_llr_tdata_i,
          keep: s_axis_llr_tkeep_i,
          last: s_axis_llr_tlast_i,
          user: s_axis_llr_tuser_i
      };

  // The stream stays stalled until the array has been zero-filled after reset. Terms that do not
  // depend on tuser join the fast check at its region select.
  assign open_gate = slice_ready && fill_done_i && (port_mid_q || slow_pass);
  assign fast_gate = slice_ready && fill_done_i && !unsafe_q;
  assign s_axis_llr_tready_o = open_gate || (fast_hit != '0);

  gsk_skid #(
      .data_t(beat_t)
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (port_take),
      .in_ready_o (slice_ready),
      .in_data_i  (in_beat),
      .out_valid_o(beat_valid),
      .out_ready_i(accept),
      .out_data_o (beat)
  );

  // FIRST-BEAT CLASSIFICATION
  // The range and tag compares run for every region side by side and the region picks a result,
  // to keep the event outputs short.
  logic                  first;
  logic [     SlotW-1:0] slot_sum;
  logic [NumRegions-1:0] below_limit;
  logic [NumRegions-1:0] tag_now;
  logic                  in_range;
  logic                  tag_current;

  always_comb begin
    for (int unsigned r = 0; r < NumRegions; r++) begin
      below_limit[r] = (CceW + 1)'(beat.user.cce) < region_limit_q[r];
      tag_now[r]     = (beat.user.occasion == occasion_tag_i[r]);
    end
  end

  assign first       = !mid_q;
  assign slot_sum    = SlotW'(region_base_q[beat.user.region] + beat.user.cce);
  assign in_range    = below_limit[beat.user.region];
  assign tag_current = tag_now[beat.user.region];

  // BEAT CHECKS
  logic          [     BeatW-1:0] beat_index;
  gsk_llr_user_t                  cce_user;
  logic          [     SlotW-1:0] slot;
  logic                           writing;
  logic                           stale;
  logic                           keep_ok;
  logic                           tag_change;
  logic          [           3:0] bad;
  logic                           still_current;
  logic          [NumRegions-1:0] tag_held;
  logic                           held_current;  // tag of a CCE past its first beat still current
  logic                           do_write;
  logic                           commit;
  logic                           hold;
  logic                           wr_ready_slice;

  assign beat_index = first ? '0 : beat_q;
  assign cce_user   = first ? beat.user : cce_user_q;
  assign slot       = first ? slot_sum : slot_q;
  assign writing    = first ? (tag_current && in_range) : writing_q;
  assign stale      = first ? !tag_current : stale_q;

  always_comb begin
    keep_ok = 1'b1;
    if (beat_index < LastBeat) keep_ok = (beat.keep == FullKeep);
    else if (beat_index == LastBeat) keep_ok = (beat.keep == LastKeep);
  end

  assign tag_change = !first && ({beat.user.occasion, beat.user.cce, beat.user.region} !=
                                 {cce_user_q.occasion, cce_user_q.cce, cce_user_q.region});

  always_comb begin
    bad = first ? '0 : bad_q;
    bad[ReasonRange] = bad[ReasonRange] || (first && !in_range);
    bad[ReasonTag] = bad[ReasonTag] || tag_change;
    bad[ReasonKeep] = bad[ReasonKeep] || !keep_ok;
    bad[ReasonCount]   = bad[ReasonCount] || (beat_index >= ExtraBeat) ||
        (beat.last && beat_index < LastBeat);
  end

  always_comb begin
    for (int unsigned r = 0; r < NumRegions; r++) begin
      tag_held[r] = (cce_user_q.occasion == occasion_tag_i[r]);
    end
  end

  assign held_current = tag_held[cce_user_q.region];
  assign still_current = first ? tag_current : held_current;
  assign do_write = writing && (bad == '0) && (beat_index <= LastBeat);
  assign commit = do_write && beat.last && (beat_index == LastBeat) && still_current;

  // A second commit waits for the first one to reach the array, so slot_valid_o never runs ahead
  // of the data. The wait ends on the registered pending flag, not on commit_done_i, which comes
  // from the array arbiter late in the cycle and would otherwise reach the event outputs.
  always_comb begin
    hold = 1'b0;
    if (commit && pending_q) hold = 1'b1;
    if (do_write && !wr_ready_slice) hold = 1'b1;
  end

  assign accept = beat_valid && !hold;

  // SATURATION
  logic [BufDataW-1:0] saturated;

  always_comb begin
    for (int unsigned lane = 0; lane < LlrPerBeat; lane++) begin
      logic signed [InLlrW-1:0] llr;
      llr = beat.data[lane*InLlrW+:InLlrW];
      if (!beat.keep[lane]) llr = '0;
      else if (llr > SatHigh) llr = SatHigh;
      else if (llr < SatLow) llr = SatLow;
      saturated[lane*ChanLlrW+:ChanLlrW] = llr[ChanLlrW-1:0];
    end
  end

  // WRITE SLICE
  write_t write_in;
  write_t write_out;

  assign write_in = '{addr: {slot, beat_index[2:0]}, data: saturated, commit: commit};

  gsk_skid #(
      .data_t(write_t)
  ) u_write_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept && do_write),
      .in_ready_o (wr_ready_slice),
      .in_data_i  (write_in),
      .out_valid_o(wr_valid_o),
      .out_ready_i(wr_ready_i),
      .out_data_o (write_out)
  );

  assign wr_addr_o   = write_out.addr;
  assign wr_data_o   = write_out.data;
  assign wr_commit_o = write_out.commit;

  // FRAMING STATE
  logic [BeatCountW-1:0] beat_count;

  assign beat_count = first ? '0 : beat_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q        <= 1'b0;
      beat_q       <= '0;
      beat_count_q <= '0;
      cce_user_q   <= '0;
      slot_q       <= '0;
      writing_q    <= 1'b0;
      stale_q      <= 1'b0;
      bad_q        <= '0;
    end else if (accept) begin
      mid_q        <= !beat.last;
      beat_q       <= (beat_index == ExtraBeat) ? ExtraBeat : beat_index + 1'b1;
      beat_count_q <= (beat_count == '1) ? beat_count : beat_count + 1'b1;
      bad_q        <= bad;
      if (first) begin
        cce_user_q <= beat.user;
        slot_q     <= slot;
        writing_q  <= writing;
        stale_q    <= stale;
      end
    end
  end

  // SLOT VALID BITS
  // A commit that meets its region's step is for the occasion that ends, so it claims nothing.
  logic             claim;
  logic [Slots-1:0] clear_mask;

  assign claim = accept && commit && !occasion_step_i[cce_user.region];

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      clear_mask[s] = occasion_step_i[slot_region_q[s]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q      <= '0;
      slot_region_q  <= '{default: '0};
      pending_q      <= 1'b0;
      pending_slot_q <= '0;
    end else begin
      claimed_q <= claimed_q & ~clear_mask;
      if (claim) begin
        claimed_q[slot]     <= 1'b1;
        slot_region_q[slot] <= cce_user.region;
      end

      if (accept && commit) begin
        pending_q      <= 1'b1;
        pending_slot_q <= slot;
      end else if (commit_done_i) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    slot_valid_o = claimed_q;
    if (pending_q) slot_valid_o[pending_slot_q] = 1'b0;
  end

  // EVENTS
  // Events leave in the cycle the tlast beat is taken, not a cycle later, so the host
  // counters already hold them when a register read follows the end of the stream.
  // A malformed or stale tlast beat commits nothing, so only a full write slice can hold it.
  // The events therefore skip the commit hold, which keeps them off the write path. A tlast on a
  // first beat is always malformed, so stale_o looks only at a CCE past its first beat.
  logic cce_end;
  logic last_seen;
  logic stale_late;

  assign cce_end            = accept && beat.last;
  assign last_seen          = beat_valid && beat.last;
  assign stale_late         = writing_q && !held_current && wr_ready_slice;
  assign malformed_o        = last_seen && (bad != '0);
  assign stale_o            = last_seen && !first && (bad == '0) && (stale_q || stale_late);
  assign malformed_region_o = cce_user.region;
  assign malformed_cce_o    = cce_user.cce;
  assign malformed_reason_o = bad;
  assign stale_region_o     = cce_user.region;
  assign event_user_o       = cce_user;
  assign event_beats_o      = (beat_count == '1) ? beat_count : beat_count + 1'b1;

  // ASSERTIONS
  if (CceW != 2 * Digits) begin : gen_digits_check
    $error("the fast check compares CCE indices of %0d bits", 2 * Digits);
  end

`ifndef SYNTHESIS
  logic [OccTagW-1:0] port_diff;
  logic               port_in_range;

  assign port_diff = port_user.occasion - occasion_tag_i[port_user.region];
  assign port_in_range = (CceW + 1)'(port_user.cce) < region_limit_q[port_user.region];

  newer_cce_left_on_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_take && !port_mid_q && port_in_range |-> port_diff == '0 || port_diff[OccTagW-1]);

  peek_matches_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peek_valid_q && port_valid |-> port_user == peek_user_q);

  framing_agrees_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !port_mid_q && !beat_valid |-> !mid_q);

  no_transfer_before_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_done_i |-> !s_axis_llr_tready_o);

  write_to_free_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && do_write |-> !claimed_q[slot]);

  commit_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_done_i |-> pending_q);

  malformed_on_taken_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) malformed_o == (cce_end && (bad != '0)));

  stale_on_taken_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stale_o == (cce_end && (bad == '0) && (stale || (writing && !still_current))));

  halves_compare_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      above_mark[port_user.region] == (!marked_q[port_user.region] ||
      (port_user.cce > mark_q[port_user.region])));

`endif

endmodule
