// LLR stream front end of the candidate buffer.
module gsk_llr_ingest #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter int unsigned BeatCountW = 8,
    localparam int unsigned AddrW = gsk_pkg::cfg_buf_addr_w(Cfg),
    localparam int unsigned Slots = gsk_pkg::cfg_cce_slots(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,  // block reset of the port slice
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
    // engine soft reset
    input logic freeze_i,  // engine clamp
    input logic freeze_next_i,  // clamp rises at this edge
    // hold status
    output gsk_pkg::gsk_stream_hold_e hold_reason_o,
    output gsk_pkg::gsk_llr_user_t hold_user_o,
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
    logic                first;  // first beat of a CCE by the slice's own count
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

  assign region_cfg = region_cfg_i;

  always_comb begin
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

  // PORT SLICE
  // The slice sits on the block reset, so beats that wait in it at the engine soft reset enter
  // the fresh ingest afterwards. It counts tlast itself and marks each beat, so the rest of a
  // CCE cut by that reset is recognized as such.
  beat_t in_beat;
  beat_t beat;
  logic  port_first_q;
  logic  port_take;
  logic  slice_open;
  logic  slice_valid;
  logic  beat_valid;
  logic  accept;

  assign in_beat = '{
          data: s_axis_llr_tdata_i,
          keep: s_axis_llr_tkeep_i,
          last: s_axis_llr_tlast_i,
          first: port_first_q,
          user: s_axis_llr_tuser_i
      };

  assign port_take = s_axis_llr_tvalid_i && s_axis_llr_tready_o;
  assign slice_open = fill_done_i && !freeze_i && !freeze_next_i;

  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) port_first_q <= 1'b1;
    else if (port_take) port_first_q <= s_axis_llr_tlast_i;
  end

  gsk_llr_slice #(
      .data_t(beat_t)
  ) u_port_slice (
      .clk_i      (clk_i),
      .rst_ni     (port_rst_ni),
      .open_i     (slice_open),
      .in_valid_i (s_axis_llr_tvalid_i),
      .in_ready_o (s_axis_llr_tready_o),
      .in_data_i  (in_beat),
      .out_valid_o(slice_valid),
      .out_ready_i(accept),
      .out_data_o (beat)
  );

  // No beat leaves the slice while the engine is clamped or the array is being zero-filled.
  assign beat_valid = slice_valid && fill_done_i && !freeze_i;

  // FIRST-BEAT CLASSIFICATION
  // The range and tag compares run for every region side by side and the region picks a result,
  // to keep the event outputs short.
  logic                  first;
  logic                  cut;  // rest of a CCE cut by the engine soft reset
  logic [     SlotW-1:0] slot_sum;
  logic [NumRegions-1:0] below_limit;
  logic [NumRegions-1:0] tag_now;
  logic [NumRegions-1:0] tag_ahead;
  logic [   OccTagW-1:0] tag_diff                                           [NumRegions];
  logic                  in_range;
  logic                  tag_current;
  logic                  tag_newer;

  always_comb begin
    for (int unsigned r = 0; r < NumRegions; r++) begin
      below_limit[r] = (CceW + 1)'(beat.user.cce) < region_limit_q[r];
      tag_diff[r]    = beat.user.occasion - occasion_tag_i[r];
      tag_now[r]     = (tag_diff[r] == '0);
      tag_ahead[r]   = !tag_diff[r][OccTagW-1] && (tag_diff[r] != '0);
    end
  end

  assign first       = !mid_q;
  assign cut         = first && !beat.first;
  assign slot_sum    = SlotW'(region_base_q[beat.user.region] + beat.user.cce);
  assign in_range    = below_limit[beat.user.region];
  assign tag_current = tag_now[beat.user.region];
  assign tag_newer   = tag_ahead[beat.user.region];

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
  logic                           hold_off;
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
        (beat.last && beat_index < LastBeat) || cut;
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

  // HOLD-OFF
  // A first beat is held at the head of the slice while its CCE is of a newer occasion or its slot
  // is valid. Every earlier CCE has passed this stage, so the claim bits are complete. A first beat
  // that already shows its CCE malformed is never held.
  assign hold_off = first && (bad == '0) && (tag_newer || (tag_current && claimed_q[slot_sum]));

  // A second commit waits for the first one to reach the array, so slot_valid_o never runs ahead
  // of the data. The wait ends on the registered pending flag, not on commit_done_i, which comes
  // from the array arbiter late in the cycle and would otherwise reach the event outputs.
  always_comb begin
    hold = hold_off;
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

  // HOLD STATUS
  gsk_stream_hold_e hold_reason;
  gsk_llr_user_t    hold_user;

  always_comb begin
    hold_reason = StreamHoldNone;
    hold_user   = '0;
    if (!fill_done_i || freeze_i) begin
      hold_reason = StreamHoldReset;
    end else if (beat_valid && !accept) begin
      if (hold_off) begin
        hold_reason        = tag_newer ? StreamHoldNewer : StreamHoldValidSlot;
        hold_user.region   = beat.user.region;
        hold_user.cce      = beat.user.cce;
        hold_user.occasion = beat.user.occasion;
      end else begin
        hold_reason = StreamHoldBuffer;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_reason_o <= StreamHoldReset;
      hold_user_o   <= '0;
    end else begin
      hold_reason_o <= hold_reason;
      hold_user_o   <= hold_user;
    end
  end

  // EVENTS
  // Events leave in the cycle the tlast beat is taken, not a cycle later, so the host
  // counters already hold them when a register read follows the end of the stream.
  // A malformed or stale tlast beat commits nothing and is never held off, so only a full write
  // slice can hold it. The events therefore skip the commit hold, which keeps them off the write
  // path. A tlast on a first beat is always malformed, so stale_o looks only at a CCE past its
  // first beat.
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
`ifndef SYNTHESIS
  framing_agrees_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid && mid_q |-> !beat.first);

  no_transfer_before_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_done_i |=> !s_axis_llr_tready_o);

  held_beat_is_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_off |-> first && beat.first);

  newer_never_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && first && (bad == '0) |-> !tag_newer);

  write_to_free_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && do_write |-> !claimed_q[slot]);

  commit_done_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_done_i |-> pending_q);

  malformed_on_taken_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) malformed_o == (cce_end && (bad != '0)));

  stale_on_taken_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stale_o == (cce_end && (bad == '0) && (stale || (writing && !still_current))));

  cut_cce_writes_nothing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut |-> !do_write);
`endif

endmodule
