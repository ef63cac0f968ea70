// Descriptor reader shared by both rings, with one dispatch stage per ring.
module gsk_host_fetch #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type dec_job_t = gsk_pkg::gsk_dec_job_t,
    parameter type enc_job_t = gsk_host_pkg::gsk_enc_job_t,
    localparam int unsigned NumRings = gsk_host_pkg::NumRings,
    localparam int unsigned NumRegions = gsk_pkg::NumRegions,
    localparam int unsigned BaseW = gsk_pkg::AxiAddrW,
    localparam int unsigned IdxW = gsk_host_pkg::RingIdxW,
    localparam int unsigned Log2W = gsk_host_pkg::RingLog2W,
    localparam int unsigned InFlightW = gsk_host_pkg::InFlightW,
    localparam int unsigned EntryW = gsk_host_pkg::EntryW,
    localparam int unsigned JobsPerRing = gsk_host_pkg::JobsPerRing,
    localparam int unsigned SeqW = gsk_pkg::SeqW
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // ring state
    input  logic                     [  NumRings-1:0][      BaseW-1:0] desc_base_i,
    input  logic                     [  NumRings-1:0][      Log2W-1:0] desc_log2_i,
    input  logic                     [  NumRings-1:0][       IdxW-1:0] desc_prod_i,
    input  logic                     [  NumRings-1:0][       IdxW-1:0] desc_cons_i,
    input  logic                     [  NumRings-1:0]                  enable_i,
    input  logic                     [  NumRings-1:0]                  aborting_i,
    input  logic                     [  NumRings-1:0][  InFlightW-1:0] in_flight_i,
    input  logic                     [  NumRings-1:0][       SeqW-1:0] next_seq_i,
    input  logic                     [  NumRings-1:0][JobsPerRing-1:0] entry_live_i,
    output logic                     [  NumRings-1:0]                  desc_cons_inc_o,
    output logic                     [  NumRings-1:0]                  fetch_active_o,
    output logic                     [  NumRings-1:0]                  fetch_pending_o,
    input  logic                                                       clamp_i,
    input  gsk_pkg::gsk_region_cfg_t [NumRegions-1:0]                  region_cfg_i,
    input  logic                     [NumRegions-1:0]                  region_legal_i,
    input  logic                     [NumRegions-1:0][   NumRings-1:0] region_ring_mask_i,

    // DMA reads
    output gsk_pkg::gsk_dma_cmd_t   rd_cmd_o,
    output logic                    rd_cmd_valid_o,
    input  logic                    rd_cmd_ready_i,
    input  gsk_pkg::gsk_dma_rdata_t rd_data_i,
    input  logic                    rd_data_valid_i,
    output logic                    rd_data_ready_o,

    // tracker
    output logic                                                  alloc_valid_o,
    output gsk_host_pkg::gsk_alloc_t                              alloc_o,
    output logic                                                  resolve_valid_o,
    output gsk_host_pkg::gsk_resolve_t                            resolve_o,
    output logic                       [NumRings-1:0]             dispatch_valid_o,
    output logic                       [NumRings-1:0][EntryW-1:0] dispatch_entry_o,

    // error log
    output gsk_host_pkg::gsk_log_event_t read_log_o,
    output logic                         read_log_valid_o,

    // accepted decode jobs not yet taken by the scheduler
    output logic [NumRings-1:0]                       held_valid_o,
    output logic [NumRings-1:0][gsk_pkg::RegionW-1:0] held_region_o,
    output logic [NumRings-1:0][   gsk_pkg::OccW-1:0] held_occasion_o,

    // jobs
    output dec_job_t                dec_job_o      [NumRings],
    output logic     [NumRings-1:0] dec_job_valid_o,
    input  logic     [NumRings-1:0] dec_job_ready_i,
    output enc_job_t                enc_job_o,
    output logic                    enc_job_valid_o,
    input  logic                    enc_job_ready_i
);

  import gsk_host_pkg::*;

  localparam int unsigned BeatW = gsk_pkg::AxiDataW;
  localparam int unsigned DescBeatsKept = 4;  // words 0 to 15
  localparam int unsigned EntriesPerBeat = BeatW / WordW;
  localparam int unsigned DescWords = DescBeatsKept * EntriesPerBeat;
  localparam int unsigned MaxCands = gsk_pkg::MaxCands;
  localparam int unsigned CandW = gsk_pkg::CandW;
  localparam int unsigned CceW = gsk_pkg::CceW;
  localparam int unsigned TableBeatW = 5;
  localparam int unsigned DescBeats = EntryBeats;
  localparam int unsigned NMaxUplink = 10;
  localparam int unsigned MaxAlLog2 = 4;

  typedef enum logic [3:0] {
    FIdle,
    FDescCmd,
    FDescData,
    FCheck,
    FDecide,
    FTableCmd,
    FTableData,
    FFinal
  } state_e;

  // READER STATE
  state_e                                                              state_q;
  logic                                                                ring_q;
  logic               [TableBeatW-1:0]                                 beat_q;
  logic                                                                read_error_q;
  logic                                                                discard_q;
  logic               [ FlagCount-1:0]                                 flags_q;
  logic               [           7:0]                                 info_word_q;
  logic               [           7:0]                                 max_a_q;
  logic               [     CandW-1:0]                                 first_agg_q;
  logic               [     CandW-1:0]                                 first_range_q;
  logic               [     CandW-1:0]                                 first_align_q;
  logic               [     CandW-1:0]                                 first_ke_q;

  // PER-RING STATE
  // The reader fills the state of the ring it serves, which is never a ring whose stage is full.
  logic               [  NumRings-1:0][  DescBeatsKept-1:0][BeatW-1:0] desc_q;
  gsk_pkg::gsk_cand_t [  NumRings-1:0][       MaxCands-1:0]            cands_q;
  logic               [  NumRings-1:0][           SeqW-1:0]            seq_q;
  logic               [  NumRings-1:0][         EntryW-1:0]            entry_q;
  logic               [  NumRings-1:0]                                 is_decode_q;
  logic               [  NumRings-1:0][gsk_pkg::NLog2W-1:0]            enc_n_log2_q;
  logic               [  NumRings-1:0][   gsk_pkg::EncAW:0]            enc_k_q;
  logic               [  NumRings-1:0][                1:0]            enc_n_pc_q;
  logic               [  NumRings-1:0]                                 stage_q;

  logic               [  NumRings-1:0]                                 stage_live;
  logic               [  NumRings-1:0]                                 stage_open;
  logic               [  NumRings-1:0]                                 stage_taken;
  logic                                                                enc_ring;

  // DESCRIPTOR FIELDS
  // The reader decodes and checks its own copy of the descriptor words rather than the ring
  // words behind the ring select, because that select drives hundreds of loads and its buffer
  // tree left no time for the field checks in the large build.
  logic               [  NumRings-1:0][      DescWords-1:0][WordW-1:0] ring_word;
  logic               [ DescWords-1:0][          WordW-1:0]            reader_word_q;
  logic               [ DescWords-1:0][          WordW-1:0]            word;
  always_comb begin
    ring_word = '0;
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      for (int unsigned index = 0; index < DescWords; index++) begin
        ring_word[ring][index] =
            desc_q[ring][index/EntriesPerBeat][WordW*(index%EntriesPerBeat)+:WordW];
      end
    end
  end
  assign word = reader_word_q;

  logic [                    7:0] opcode;
  logic [   gsk_pkg::JobTagW-1:0] job_tag;
  logic [   gsk_pkg::RegionW-1:0] region;
  logic [gsk_pkg::CandCountW-1:0] cand_count;
  logic [              BaseW-1:0] table_addr;
  logic [              BaseW-1:0] result_addr;

  assign opcode      = word[0][7:0];
  assign job_tag     = word[0][31:16];
  assign region      = word[1][9:8];
  assign cand_count  = word[1][22:16];
  assign table_addr  = {word[9][BaseW-33:0], word[8]};
  assign result_addr = {word[11][BaseW-33:0], word[10]};

  // FIELD CHECKS
  logic [      FlagCount-1:0] check_flags;
  logic [                7:0] check_info_word;
  logic [                7:0] max_a;
  logic [   gsk_pkg::EncAW:0] enc_k;
  logic [                1:0] enc_n_pc;
  logic [gsk_pkg::NLog2W-1:0] enc_n_log2;

  gsk_host_check #(
      .Cfg(Cfg)
  ) u_check (
      .word_i            (word),
      .ring_i            (ring_q),
      .region_legal_i    (region_legal_i),
      .region_ring_mask_i(region_ring_mask_i),
      .flags_o           (check_flags),
      .info_word_o       (check_info_word),
      .max_a_o           (max_a),
      .enc_k_o           (enc_k),
      .enc_n_pc_o        (enc_n_pc),
      .enc_n_log2_o      (enc_n_log2)
  );

  // FIRST FLAG
  function automatic logic [StatusW-1:0] first_code(input logic [FlagCount-1:0] flags);
    logic [StatusW-1:0] code;
    code = StOk;
    for (int index = int'(FlagCount) - 1; index >= 0; index--) begin
      if (flags[index]) code = StatusW'(ErrBadOpcode) + StatusW'(index);
    end
    return code;
  endfunction

  // RING CHOICE
  // The urgent ring goes first, and a ring whose stage is full waits.
  logic [NumRings-1:0] eligible;
  logic                chosen_ring;

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_eligible
    logic [IdxW-1:0] mask;
    always_comb begin
      for (int unsigned bit_index = 0; bit_index < IdxW; bit_index++) begin
        mask[bit_index] = (Log2W'(bit_index) < desc_log2_i[ring]);
      end
    end
    assign eligible[ring] = enable_i[ring] && !aborting_i[ring] && !stage_q[ring]
        && (((desc_prod_i[ring] ^ desc_cons_i[ring]) & mask) != '0)
        && (in_flight_i[ring] < InFlightW'(JobsPerRing));
  end

  assign chosen_ring = !eligible[RingUrgent];

  // TABLE ENTRY CHECKS
  logic [EntriesPerBeat-1:0]                entry_in_job;
  logic [EntriesPerBeat-1:0][MaxAlLog2-1:0] entry_al_log2;
  logic [EntriesPerBeat-1:0][     CceW-1:0] entry_start;
  logic [EntriesPerBeat-1:0][    CandW-1:0] entry_index;
  logic                                     beat_agg_hit;
  logic [         CandW-1:0]                beat_agg_first;
  logic                                     beat_range_hit;
  logic [         CandW-1:0]                beat_range_first;
  logic                                     beat_align_hit;
  logic [         CandW-1:0]                beat_align_first;
  logic                                     beat_ke_hit;
  logic [         CandW-1:0]                beat_ke_first;

  gsk_host_table u_table (
      .data_i       (rd_data_i.data),
      .beat_i       (beat_q),
      .cand_count_i (cand_count),
      .region_cces_i(region_cfg_i[region].cce_count),
      .max_a_i      (max_a_q),
      .in_job_o     (entry_in_job),
      .index_o      (entry_index),
      .start_o      (entry_start),
      .al_log2_o    (entry_al_log2),
      .agg_hit_o    (beat_agg_hit),
      .agg_first_o  (beat_agg_first),
      .range_hit_o  (beat_range_hit),
      .range_first_o(beat_range_first),
      .align_hit_o  (beat_align_hit),
      .align_first_o(beat_align_first),
      .ke_hit_o     (beat_ke_hit),
      .ke_first_o   (beat_ke_first)
  );

  // SEQUENCE
  logic desc_last;
  logic table_last;
  logic accept_now;
  logic live;
  logic [TableBeatW-1:0] table_beats;
  logic [StatusW-1:0] final_code;
  logic [StatusW-1:0] decide_code;

  assign desc_last = rd_data_valid_i && rd_data_i.last;
  assign table_last = rd_data_valid_i && rd_data_i.last;
  assign accept_now = enable_i[ring_q] && !aborting_i[ring_q] && !discard_q;
  assign live = entry_live_i[ring_q][entry_q[ring_q]];
  assign table_beats = TableBeatW'((cand_count + 7'd3) >> 2);
  assign decide_code = first_code(flags_q);

  always_comb begin
    final_code = StOk;
    if (read_error_q) final_code = ErrTableRead;
    else if (flags_q[FlagAggLevel]) final_code = ErrBadAggLevel;
    else if (flags_q[FlagCceRange]) final_code = ErrBadCceRange;
    else if (flags_q[FlagCceAlign]) final_code = ErrBadCceAlign;
    else if (flags_q[FlagKE]) final_code = ErrBadKE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FIdle;
      ring_q        <= 1'b0;
      seq_q         <= '0;
      entry_q       <= '0;
      stage_q       <= '0;
      beat_q        <= '0;
      read_error_q  <= 1'b0;
      discard_q     <= 1'b0;
      flags_q       <= '0;
      info_word_q   <= '0;
      max_a_q       <= '0;
      first_agg_q   <= '0;
      first_range_q <= '0;
      first_align_q <= '0;
      first_ke_q    <= '0;
      is_decode_q   <= '0;
      enc_n_log2_q  <= '0;
      enc_k_q       <= '0;
      enc_n_pc_q    <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        if (stage_taken[ring] || !stage_live[ring]) stage_q[ring] <= 1'b0;
      end

      unique case (state_q)
        FIdle: begin
          if (eligible != '0) begin
            ring_q       <= chosen_ring;
            beat_q       <= '0;
            read_error_q <= 1'b0;
            discard_q    <= 1'b0;
            state_q      <= FDescCmd;
          end
        end

        // The read is issued in the first cycle of FDescCmd. Any cycle with ENABLE low from then
        // until the last beat discards it, even if ENABLE is set again before the data arrives.
        FDescCmd: begin
          if (!enable_i[ring_q]) discard_q <= 1'b1;
          if (rd_cmd_ready_i) state_q <= FDescData;
        end

        FDescData: begin
          if (!enable_i[ring_q]) discard_q <= 1'b1;
          if (rd_data_valid_i) begin
            beat_q       <= beat_q + 1'b1;
            read_error_q <= read_error_q || rd_data_i.error;
            if (desc_last) begin
              if (!accept_now) begin
                state_q <= FIdle;
              end else if (read_error_q || rd_data_i.error) begin
                state_q <= FIdle;
              end else begin
                seq_q[ring_q]   <= next_seq_i[ring_q];
                entry_q[ring_q] <= next_seq_i[ring_q][EntryW-1:0];
                state_q         <= FCheck;
              end
            end
          end
        end

        FCheck: begin
          flags_q              <= check_flags;
          info_word_q          <= check_info_word;
          max_a_q              <= max_a;
          is_decode_q[ring_q]  <= (opcode == OpDecode);
          enc_n_log2_q[ring_q] <= enc_n_log2;
          enc_k_q[ring_q]      <= enc_k;
          enc_n_pc_q[ring_q]   <= enc_n_pc;
          state_q              <= FDecide;
        end

        FDecide: begin
          beat_q       <= '0;
          read_error_q <= 1'b0;
          if (!live) begin
            state_q <= FIdle;
          end else if (decide_code != StOk) begin
            state_q <= FIdle;
          end else if (is_decode_q[ring_q] && (cand_count != '0)) begin
            state_q <= FTableCmd;
          end else begin
            stage_q[ring_q] <= 1'b1;
            state_q         <= FIdle;
          end
        end

        FTableCmd: begin
          if (rd_cmd_ready_i) state_q <= FTableData;
        end

        FTableData: begin
          if (rd_data_valid_i) begin
            beat_q       <= beat_q + 1'b1;
            read_error_q <= read_error_q || rd_data_i.error;
            if (beat_agg_hit && !flags_q[FlagAggLevel]) begin
              flags_q[FlagAggLevel] <= 1'b1;
              first_agg_q <= beat_agg_first;
            end
            if (beat_range_hit && !flags_q[FlagCceRange]) begin
              flags_q[FlagCceRange] <= 1'b1;
              first_range_q <= beat_range_first;
            end
            if (beat_align_hit && !flags_q[FlagCceAlign]) begin
              flags_q[FlagCceAlign] <= 1'b1;
              first_align_q <= beat_align_first;
            end
            if (beat_ke_hit && !flags_q[FlagKE]) begin
              flags_q[FlagKE] <= 1'b1;
              first_ke_q <= beat_ke_first;
            end
            if (table_last) state_q <= FFinal;
          end
        end

        FFinal: begin
          if (live && (final_code == StOk)) stage_q[ring_q] <= 1'b1;
          state_q <= FIdle;
        end

        default: state_q <= FIdle;
      endcase
    end
  end

  // Descriptor words and table entries are datapath state with no reset.
  always_ff @(posedge clk_i) begin
    if ((state_q == FDescData) && rd_data_valid_i && (beat_q < TableBeatW'(DescBeatsKept))) begin
      desc_q[ring_q][beat_q[1:0]] <= rd_data_i.data;
      reader_word_q[beat_q[1:0]*EntriesPerBeat+:EntriesPerBeat] <= rd_data_i.data;
    end
    if ((state_q == FTableData) && rd_data_valid_i) begin
      for (int unsigned slot = 0; slot < EntriesPerBeat; slot++) begin
        if (entry_in_job[slot]) begin
          cands_q[ring_q][entry_index[slot]].start_cce <= entry_start[slot];
          cands_q[ring_q][entry_index[slot]].al_log2   <= gsk_pkg::AlW'(entry_al_log2[slot]);
        end
      end
    end
  end

  // DMA COMMANDS
  logic [IdxW-1:0] cons_masked;
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < IdxW; bit_index++) begin
      cons_masked[bit_index] = desc_cons_i[ring_q][bit_index]
          && (Log2W'(bit_index) < desc_log2_i[ring_q]);
    end
  end

  // Software may move DESC_BASE or DESC_CONS once ENABLE is low, so a command still waiting
  // for the DMA engine then keeps the address it was issued with.
  logic [BaseW-1:0] desc_addr;
  logic [BaseW-1:0] desc_addr_q;

  assign desc_addr = desc_base_i[ring_q] + (BaseW'(cons_masked) << EntryBytesLog2);

  always_ff @(posedge clk_i) begin
    if ((state_q == FDescCmd) && !discard_q) desc_addr_q <= desc_addr;
  end

  always_comb begin
    rd_cmd_o       = '0;
    rd_cmd_valid_o = 1'b0;
    if (state_q == FDescCmd) begin
      rd_cmd_valid_o = 1'b1;
      rd_cmd_o.addr  = discard_q ? desc_addr_q : desc_addr;
      rd_cmd_o.beats = gsk_pkg::DmaBeatsW'(DescBeats);
    end else if (state_q == FTableCmd) begin
      rd_cmd_valid_o = 1'b1;
      rd_cmd_o.addr  = table_addr;
      rd_cmd_o.beats = gsk_pkg::DmaBeatsW'(table_beats);
    end
  end

  assign rd_data_ready_o = (state_q == FDescData) || (state_q == FTableData);

  // TRACKER EVENTS
  always_comb begin
    alloc_valid_o   = 1'b0;
    alloc_o         = '0;
    desc_cons_inc_o = '0;
    if ((state_q == FDescData) && desc_last && accept_now) begin
      alloc_valid_o           = 1'b1;
      desc_cons_inc_o[ring_q] = 1'b1;
      alloc_o.ring            = ring_q;
      alloc_o.read_error      = read_error_q || rd_data_i.error;
      if (!alloc_o.read_error) begin
        alloc_o.opcode      = opcode;
        alloc_o.tag         = job_tag;
        alloc_o.result_addr = result_addr;
      end
    end
  end

  always_comb begin
    resolve_valid_o = 1'b0;
    resolve_o       = '0;
    resolve_o.ring  = ring_q;
    resolve_o.entry = entry_q[ring_q];
    if ((state_q == FDecide) && live) begin
      if (decide_code != StOk) begin
        resolve_valid_o  = 1'b1;
        resolve_o.status = decide_code;
        resolve_o.info   = {8'h0, info_word_q};
      end
    end else if ((state_q == FFinal) && live && (final_code != StOk)) begin
      resolve_valid_o  = 1'b1;
      resolve_o.status = final_code;
      unique case (final_code)
        ErrBadAggLevel: resolve_o.info = {2'b0, first_agg_q, 8'd8};
        ErrBadCceRange: resolve_o.info = {2'b0, first_range_q, 8'd8};
        ErrBadCceAlign: resolve_o.info = {2'b0, first_align_q, 8'd8};
        ErrBadKE: resolve_o.info = {2'b0, first_ke_q, 8'd4};
        default: resolve_o.info = 16'd8;
      endcase
    end
  end

  // READ ERROR EVENTS
  // A read is logged at its last beat, and only while its job is accepted and live then.
  logic desc_read_failed;
  logic table_read_failed;

  assign desc_read_failed = alloc_valid_o && alloc_o.read_error;
  assign table_read_failed = (state_q == FTableData) && table_last && live
      && (read_error_q || rd_data_i.error);
  assign read_log_valid_o = desc_read_failed || table_read_failed;

  always_comb begin
    read_log_o           = '0;
    read_log_o.seq_valid = 1'b1;
    read_log_o.ring      = ring_q;
    if (state_q == FTableData) begin
      read_log_o.code = ErrTableRead;
      read_log_o.seq  = seq_q[ring_q];
      read_log_o.info = table_addr[WordW-1:0];
    end else begin
      read_log_o.code = ErrDescRead;
      read_log_o.seq  = next_seq_i[ring_q];
      read_log_o.info = desc_addr_q[WordW-1:0];
    end
  end

  // DISPATCH STAGES

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_stage
    assign stage_live[ring] = entry_live_i[ring][entry_q[ring]];
    assign stage_open[ring] = stage_q[ring] && stage_live[ring] && !clamp_i && !aborting_i[ring];
    assign dec_job_valid_o[ring] = stage_open[ring] && is_decode_q[ring];
    assign stage_taken[ring] = (dec_job_valid_o[ring] && dec_job_ready_i[ring])
        || (enc_job_valid_o && enc_job_ready_i && (enc_ring == ring[0]));
    assign dispatch_valid_o[ring] = stage_taken[ring];
    assign dispatch_entry_o[ring] = entry_q[ring];
  end

  // The encoder port shows the urgent stage whenever it holds an encode job.
  assign enc_ring = !(stage_q[RingUrgent] && !is_decode_q[RingUrgent]);
  assign enc_job_valid_o = stage_open[enc_ring] && !is_decode_q[enc_ring];

  // DECODE JOBS
  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_dec_job
    logic     [DescWords-1:0][WordW-1:0] stage_word;
    logic     [          3:0]            stage_list;
    dec_job_t                            stage_job;

    assign stage_word = ring_word[ring];
    assign stage_list = stage_word[2][11:8];

    assign dec_job_o[ring] = stage_job;

    always_comb begin
      stage_job                  = '0;
      stage_job.ring             = ring[0];
      stage_job.seq              = seq_q[ring];
      stage_job.tag              = stage_word[0][31:16];
      stage_job.region           = stage_word[1][9:8];
      stage_job.occasion         = stage_word[1][7:0];
      stage_job.last_of_occasion = stage_word[0][8];
      stage_job.num_cands        = stage_word[1][22:16];
      stage_job.cands            = cands_q[ring];
      stage_job.num_sizes        = stage_word[1][26:24];
      for (int unsigned size = 0; size < gsk_pkg::MaxSizes; size++) begin
        stage_job.sizes[size] = stage_word[4][8*size+:8];
        stage_job.rnti[size]  = stage_word[5+size/2][16*(size%2)+:16];
      end
      stage_job.n_max_log2_ten = (stage_word[2][3:0] == 4'(NMaxUplink));
      stage_job.rnti_valid     = stage_word[2][19:16];
      unique case (stage_list)
        4'd2: stage_job.list_log2 = 2'd1;
        4'd4: stage_job.list_log2 = 2'd2;
        4'd8: stage_job.list_log2 = 2'd3;
        default: stage_job.list_log2 = 2'd0;
      endcase
      stage_job.base_factor  = stage_word[3][7:0];
      stage_job.slope_factor = stage_word[3][15:8];
      stage_job.limit_enable = stage_word[3][16];
      stage_job.gate_factor  = stage_word[3][31:24];
      stage_job.result_addr  = {stage_word[11][BaseW-33:0], stage_word[10]};
    end

`ifndef SYNTHESIS
    // Compare the stage flops rather than the job struct, because Verilator's $stable reports
    // a change of the generate-local struct where none is seen at the ports.
    dec_job_stable_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dec_job_valid_o[ring] && !dec_job_ready_i[ring]
        |=> ($stable(
        desc_q[ring]
    ) && $stable(
        cands_q[ring]
    ) && $stable(
        seq_q[ring]
    )) || !dec_job_valid_o[ring]);
`endif
  end

  // ENCODE JOB
  logic [gsk_pkg::EncEW-1:0] enc_e;
  assign enc_e = ring_word[enc_ring][1][29:16];

  always_comb begin
    enc_job_o = '0;
    enc_job_o.ring = enc_ring;
    enc_job_o.seq = seq_q[enc_ring];
    enc_job_o.tag = ring_word[enc_ring][0][31:16];
    enc_job_o.loopback = ring_word[enc_ring][2][0];
    enc_job_o.bit_interleave = ring_word[enc_ring][2][1];
    enc_job_o.a = ring_word[enc_ring][1][9:0];
    enc_job_o.k = enc_k_q[enc_ring];
    enc_job_o.n_pc = enc_n_pc_q[enc_ring];
    enc_job_o.e = enc_e;
    enc_job_o.n_log2 = enc_n_log2_q[enc_ring];
    enc_job_o.mode =
        gsk_pkg::polar_rm_mode(enc_k_q[enc_ring][gsk_pkg::KW+1:0], enc_e, enc_n_log2_q[enc_ring]);
    enc_job_o.rnti = ring_word[enc_ring][3][15:0];
    enc_job_o.payload_addr = {ring_word[enc_ring][9][BaseW-33:0], ring_word[enc_ring][8]};
  end

  // HELD DECODE JOBS
  // A job counts towards its occasion's release from the cycle of its acceptance, so a
  // release decided in that cycle already waits for it. The reader and the stage of one ring
  // never hold a job at the same time, and both keep it in that ring's descriptor words.
  logic held_state;
  logic held_accept;

  assign held_state = (state_q == FCheck) || (state_q == FDecide) || (state_q == FTableCmd) ||
      (state_q == FTableData) || (state_q == FFinal);
  assign held_accept = (state_q == FDescData) && desc_last && accept_now && !read_error_q &&
      !rd_data_i.error;

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_held
    logic reader_held;
    assign reader_held = (held_state || held_accept) && (ring_q == ring[0])
        && (ring_word[ring][0][7:0] == OpDecode);
    assign held_valid_o[ring] = reader_held || (stage_q[ring] && is_decode_q[ring]);
    assign held_region_o[ring] = ring_word[ring][1][9:8];
    assign held_occasion_o[ring] = ring_word[ring][1][7:0];
    assign fetch_active_o[ring] = ((state_q != FIdle) && (ring_q == ring[0])) || stage_q[ring];
    assign fetch_pending_o[ring] = ((state_q == FDescCmd) || (state_q == FDescData))
        && (ring_q == ring[0]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  alloc_needs_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_o |-> in_flight_i[alloc_o.ring] < InFlightW'(JobsPerRing));

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_stage_asserts
    dispatch_is_live_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid_o[ring] |-> entry_live_i[ring][entry_q[ring]]);

    reader_skips_full_stage_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_q[ring] |-> (state_q == FIdle) || (ring_q != ring[0]));

    stage_is_live_job_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_q[ring] && stage_live[ring] |-> in_flight_i[ring] != '0);
  end

  single_reader_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {alloc_valid_o, resolve_valid_o}
  ));

  encode_port_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enc_job_valid_o |-> stage_q[enc_ring] && !is_decode_q[enc_ring]);

  empty_job_reads_no_table_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == FTableCmd) |-> (cand_count != '0));

  single_read_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_data_valid_i |-> rd_data_i.tag == '0);

  discarded_read_not_accepted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == FDescData) && discard_q |-> !alloc_valid_o && !held_accept);

  reader_ring_held_while_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == FDescData) && !desc_last |=> (state_q == FDescData) && $stable(
      ring_q
  ));

  read_command_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_cmd_valid_o && !rd_cmd_ready_i |=> rd_cmd_valid_o && $stable(
      rd_cmd_o
  ));

  read_log_needs_error_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_log_valid_o |-> rd_data_valid_i && rd_data_i.last && !discard_q
      && (read_error_q || rd_data_i.error));

  data_only_when_reading_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_data_valid_i |-> (state_q == FDescData) || (state_q == FTableData));
`endif

endmodule
