// Job tracker: per-ring sequence order, candidate and job record writes, completion index.
module gsk_host_tracker #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    parameter type cand_rec_t = gsk_pkg::gsk_cand_rec_t,
    parameter type job_done_t = gsk_host_pkg::gsk_job_done_t,
    localparam int unsigned NumRings = gsk_host_pkg::NumRings,
    localparam int unsigned Jobs = gsk_host_pkg::JobsPerRing,
    localparam int unsigned EntryW = gsk_host_pkg::EntryW,
    localparam int unsigned InFlightW = gsk_host_pkg::InFlightW,
    localparam int unsigned BaseW = gsk_pkg::AxiAddrW,
    localparam int unsigned IdxW = gsk_host_pkg::RingIdxW,
    localparam int unsigned Log2W = gsk_host_pkg::RingLog2W,
    localparam int unsigned SeqW = gsk_pkg::SeqW
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // fetch
    input logic                                                  alloc_valid_i,
    input gsk_host_pkg::gsk_alloc_t                              alloc_i,
    input logic                                                  resolve_valid_i,
    input gsk_host_pkg::gsk_resolve_t                            resolve_i,
    input logic                       [NumRings-1:0]             dispatch_valid_i,
    input logic                       [NumRings-1:0][EntryW-1:0] dispatch_entry_i,

    // ring control
    input  logic [NumRings-1:0]                abort_start_i,
    input  logic                               clamp_i,
    input  logic [NumRings-1:0][    BaseW-1:0] cpl_base_i,
    input  logic [NumRings-1:0][    Log2W-1:0] cpl_log2_i,
    input  logic [NumRings-1:0][     IdxW-1:0] cpl_prod_i,
    input  logic [NumRings-1:0][     IdxW-1:0] cpl_cons_i,
    output logic [NumRings-1:0]                cpl_prod_inc_o,
    output logic [NumRings-1:0]                fatal_set_o,
    output logic [NumRings-1:0][InFlightW-1:0] in_flight_o,
    output logic [NumRings-1:0][     SeqW-1:0] next_seq_o,
    output logic [NumRings-1:0][     Jobs-1:0] entry_live_o,

    // scheduler
    input  job_done_t job_done_i,
    input  logic      job_done_valid_i,
    output logic      job_done_ready_o,
    input  cand_rec_t cand_rec_i,
    input  logic      cand_rec_valid_i,
    output logic      cand_rec_ready_o,

    // DMA writes
    output gsk_pkg::gsk_dma_cmd_t   wr_cmd_o,
    output logic                    wr_cmd_valid_o,
    input  logic                    wr_cmd_ready_i,
    output gsk_pkg::gsk_dma_wdata_t wr_data_o,
    output logic                    wr_data_valid_o,
    input  logic                    wr_data_ready_i,
    input  gsk_pkg::gsk_dma_wrsp_t  wr_rsp_i,
    input  logic                    wr_rsp_valid_i,
    output logic                    wr_rsp_ready_o,

    // log and counters
    output gsk_host_pkg::gsk_log_event_t log_event_o,
    output logic                         log_valid_o,
    input  logic                         log_ready_i,
    output logic                         job_record_o,
    output logic                         cand_record_o
);

  import gsk_host_pkg::*;

  localparam int unsigned CountW = gsk_pkg::CandCountW;
  localparam int unsigned InfoW = 16;
  localparam int unsigned BeatW = gsk_pkg::AxiDataW;
  localparam int unsigned RecordW = EntryBeats * BeatW;
  localparam int unsigned BeatCountW = $clog2(EntryBeats);
  localparam int unsigned PayloadBit = 128;
  localparam int unsigned PathMetricBit = 320;
  localparam int unsigned MetricW = gsk_pkg::OffsetW;

  // ENTRY STATE
  logic [NumRings-1:0][     Jobs-1:0]                       valid_q;
  logic [NumRings-1:0][     Jobs-1:0]                       dispatched_q;
  logic [NumRings-1:0][     Jobs-1:0]                       done_q;
  logic [NumRings-1:0][     Jobs-1:0]                       forced_q;
  logic [NumRings-1:0][     Jobs-1:0]                       started_q;
  logic [NumRings-1:0][     Jobs-1:0][         StatusW-1:0] status_q;
  logic [NumRings-1:0][     Jobs-1:0][           InfoW-1:0] info_q;
  logic [NumRings-1:0][     Jobs-1:0][                 7:0] opcode_q;
  logic [NumRings-1:0][     Jobs-1:0][gsk_pkg::JobTagW-1:0] tag_q;
  logic [NumRings-1:0][     Jobs-1:0][           BaseW-1:0] result_addr_q;
  logic [NumRings-1:0][     Jobs-1:0][          CountW-1:0] outstanding_q;
  logic [NumRings-1:0][     Jobs-1:0][          CountW-1:0] written_q;
  logic [NumRings-1:0][     Jobs-1:0][          CountW-1:0] failed_q;
  logic [NumRings-1:0][     Jobs-1:0][          CountW-1:0] detected_q;
  logic [NumRings-1:0][     Jobs-1:0][          CountW-1:0] cand_errors_q;

  // RING STATE
  logic [NumRings-1:0][     SeqW-1:0]                       head_seq_q;
  logic [NumRings-1:0][     SeqW-1:0]                       next_seq_q;
  logic [NumRings-1:0]                                      job_write_q;
  logic [NumRings-1:0]                                      dropping_q;
  logic                                                     clamp_q;
  logic                                                     clamp_rise;
  logic [NumRings-1:0][   EntryW-1:0]                       head;
  logic [NumRings-1:0][InFlightW-1:0]                       in_flight;

  assign clamp_rise = clamp_i && !clamp_q;

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_ring_view
    assign head[ring] = head_seq_q[ring][EntryW-1:0];
    assign in_flight[ring] = next_seq_q[ring][InFlightW-1:0] - head_seq_q[ring][InFlightW-1:0];
    assign entry_live_o[ring] = valid_q[ring] & ~forced_q[ring];
  end

  assign in_flight_o = in_flight;
  assign next_seq_o  = next_seq_q;

  // HEAD READINESS
  logic [NumRings-1:0] head_ready;
  logic [NumRings-1:0] cpl_space;
  logic [NumRings-1:0] record_ready;
  logic [NumRings-1:0] drop_ready;

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_head
    logic [IdxW-1:0] mask;
    logic [IdxW-1:0] prod_next;
    always_comb begin
      for (int unsigned bit_index = 0; bit_index < IdxW; bit_index++) begin
        mask[bit_index] = (Log2W'(bit_index) < cpl_log2_i[ring]);
      end
    end
    assign prod_next = cpl_prod_i[ring] + 1'b1;
    assign cpl_space[ring] = ((prod_next ^ cpl_cons_i[ring]) & mask) != '0;
    assign head_ready[ring] = valid_q[ring][head[ring]] && done_q[ring][head[ring]]
        && !started_q[ring][head[ring]] && (outstanding_q[ring][head[ring]] == '0);
    assign record_ready[ring] = head_ready[ring] && !dropping_q[ring] && !job_write_q[ring]
        && cpl_space[ring];
    assign drop_ready[ring] = head_ready[ring] && dropping_q[ring];
  end

  // WRITE ENGINE
  logic                                   engine_busy_q;
  logic                                   cmd_sent_q;
  logic                  [BeatCountW-1:0] beat_q;
  logic                  [   RecordW-1:0] record_q;
  gsk_pkg::gsk_dma_cmd_t                  cmd_q;
  logic                                   load_job;
  logic                                   load_ring;
  logic                                   load_cand;
  logic                                   engine_done;
  logic                  [   RecordW-1:0] job_record;
  logic                  [   RecordW-1:0] cand_record;
  logic                  [     BaseW-1:0] job_addr;
  logic                  [     BaseW-1:0] cand_addr;
  logic                                   cand_ring;
  logic                  [    EntryW-1:0] cand_entry;

  assign load_job         = !engine_busy_q && (record_ready != '0);
  assign load_ring        = !record_ready[RingUrgent];
  assign cand_rec_ready_o = !engine_busy_q && (record_ready == '0) && !clamp_i;
  assign load_cand        = cand_rec_valid_i && cand_rec_ready_o;
  assign cand_ring        = cand_rec_i.ring;
  assign cand_entry       = cand_rec_i.seq[EntryW-1:0];
  assign job_done_ready_o = !clamp_i;

  // job record image
  always_comb begin
    logic [StatusW-1:0] status;
    logic [EntryW-1:0]  entry;
    logic [IdxW-1:0]    slot;
    entry  = head[load_ring];
    status = status_q[load_ring][entry];
    if (!forced_q[load_ring][entry] && (failed_q[load_ring][entry] != '0)
        && (status < StatusRuntimeFirst)) begin
      status = ErrCandWrite;
    end
    job_record = '0;
    job_record[31:0] = {tag_q[load_ring][entry], head_seq_q[load_ring]};
    job_record[63:32] = {8'h0, 8'(failed_q[load_ring][entry]), opcode_q[load_ring][entry], status};
    job_record[95:64] = {
      8'h0,
      8'(cand_errors_q[load_ring][entry]),
      8'(detected_q[load_ring][entry]),
      8'(written_q[load_ring][entry])
    };
    job_record[127:96] = 32'(info_q[load_ring][entry]);
    for (int unsigned bit_index = 0; bit_index < IdxW; bit_index++) begin
      slot[bit_index] = cpl_prod_i[load_ring][bit_index]
          && (Log2W'(bit_index) < cpl_log2_i[load_ring]);
    end
    job_addr = cpl_base_i[load_ring] + (BaseW'(slot) << EntryBytesLog2);
  end

  // candidate record image
  always_comb begin
    gsk_pkg::gsk_cand_result_t result;
    logic                      shown;
    logic                      error_record;
    result = cand_rec_i.result;
    shown = result.detected;
    error_record = (result.status != gsk_pkg::CandOk);
    cand_record = '0;
    cand_record[7:0] = StatusW'(result.status);
    cand_record[8] = result.detected;
    cand_record[10:9] = error_record ? '0 : result.size_index;
    cand_record[13:12] = shown ? result.rnti_index : '0;
    cand_record[18:16] = shown ? result.selected_path : '0;
    cand_record[55:32] = shown ? result.metric : '0;
    cand_record[74:64] = error_record ? '0 : result.et_index;
    cand_record[111:96] = error_record ? '0 : result.cycles;
    cand_record[PayloadBit+:gsk_pkg::MaxA] = shown ? result.payload : '0;
    for (int unsigned path = 0; path < gsk_pkg::MaxPaths; path++) begin
      cand_record[PathMetricBit+MetricW*path+:MetricW] =
          (path < Cfg.NumPaths) ? result.path_metrics[path] : gsk_pkg::MetricNone;
    end
    cand_addr = result_addr_q[cand_ring][cand_entry] + (BaseW'(cand_rec_i.cand) << EntryBytesLog2);
  end

  assign engine_done = wr_data_valid_o && wr_data_ready_i
      && (beat_q == BeatCountW'(EntryBeats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_busy_q <= 1'b0;
      cmd_sent_q    <= 1'b0;
      beat_q        <= '0;
      cmd_q         <= '0;
    end else if (!engine_busy_q) begin
      beat_q     <= '0;
      cmd_sent_q <= 1'b0;
      if (load_job) begin
        engine_busy_q <= 1'b1;
        cmd_q.addr    <= job_addr;
        cmd_q.beats   <= gsk_pkg::DmaBeatsW'(EntryBeats);
        cmd_q.tag     <= {load_ring, head[load_ring]};
      end else if (load_cand) begin
        engine_busy_q <= 1'b1;
        cmd_q.addr    <= cand_addr;
        cmd_q.beats   <= gsk_pkg::DmaBeatsW'(EntryBeats);
        cmd_q.tag     <= {cand_ring, cand_entry};
      end
    end else begin
      if (wr_cmd_ready_i) cmd_sent_q <= 1'b1;
      if (wr_data_valid_o && wr_data_ready_i) beat_q <= beat_q + 1'b1;
      if (engine_done) engine_busy_q <= 1'b0;
    end
  end

  // The record image is datapath state with no reset.
  always_ff @(posedge clk_i) begin
    if (!engine_busy_q && load_job) record_q <= job_record;
    else if (!engine_busy_q && load_cand) record_q <= cand_record;
  end

  // Data beats follow the accepted command.
  assign wr_cmd_o        = cmd_q;
  assign wr_cmd_valid_o  = engine_busy_q && !cmd_sent_q;
  assign wr_data_valid_o = engine_busy_q && cmd_sent_q;
  assign wr_data_o.data  = record_q[BeatW*beat_q+:BeatW];
  assign wr_data_o.strb  = '1;
  assign wr_data_o.last  = (beat_q == BeatCountW'(EntryBeats - 1));
  assign wr_rsp_ready_o  = 1'b1;

  // RESPONSES
  logic              rsp_ring;
  logic [EntryW-1:0] rsp_entry;
  logic              rsp_job;

  assign rsp_ring = wr_rsp_i.tag[EntryW];
  assign rsp_entry = wr_rsp_i.tag[EntryW-1:0];
  assign rsp_job   = wr_rsp_valid_i && job_write_q[rsp_ring] && (rsp_entry == head[rsp_ring])
      && started_q[rsp_ring][rsp_entry];

  logic [NumRings-1:0] retire;
  logic [NumRings-1:0] job_ok;
  logic [NumRings-1:0] job_failed;

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_retire
    assign job_ok[ring] = rsp_job && (rsp_ring == ring) && !wr_rsp_i.error;
    assign job_failed[ring] = rsp_job && (rsp_ring == ring) && wr_rsp_i.error;
    assign retire[ring] = job_ok[ring] || job_failed[ring] || drop_ready[ring];
  end

  assign cpl_prod_inc_o = job_ok;
  assign fatal_set_o    = job_failed;
  assign job_record_o   = |job_ok;
  assign cand_record_o  = wr_rsp_valid_i && !rsp_job && !wr_rsp_i.error;

  // RING COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_seq_q  <= '0;
      next_seq_q  <= '0;
      job_write_q <= '0;
      dropping_q  <= '0;
      clamp_q     <= 1'b0;
    end else begin
      clamp_q <= clamp_i;
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        if (alloc_valid_i && (alloc_i.ring == ring[0])) next_seq_q[ring] <= next_seq_q[ring] + 1'b1;
        if (retire[ring]) head_seq_q[ring] <= head_seq_q[ring] + 1'b1;
        if (load_job && (load_ring == ring[0])) job_write_q[ring] <= 1'b1;
        if (rsp_job && (rsp_ring == ring[0])) job_write_q[ring] <= 1'b0;
        if (job_failed[ring]) begin
          dropping_q[ring] <= 1'b1;
        end else if (in_flight[ring] == '0) begin
          dropping_q[ring] <= 1'b0;
        end
      end
    end
  end

  // ENTRIES
  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_ring
    for (genvar entry = 0; entry < Jobs; entry++) begin : gen_entry
      logic hit_alloc;
      logic hit_resolve;
      logic hit_dispatch;
      logic hit_done;
      logic hit_cand;
      logic hit_rsp;
      logic hit_abort;
      logic hit_reset;
      logic hit_start;
      logic hit_retire;

      assign hit_alloc = alloc_valid_i && (alloc_i.ring == ring) && (next_seq_q[ring][EntryW-1:0] == entry);
      assign hit_resolve = resolve_valid_i && (resolve_i.ring == ring) && (resolve_i.entry == entry);
      assign hit_dispatch = dispatch_valid_i[ring] && (dispatch_entry_i[ring] == entry);
      assign hit_done = job_done_valid_i && job_done_ready_o && (job_done_i.ring == ring)
          && (job_done_i.seq[EntryW-1:0] == entry);
      assign hit_cand = load_cand && !load_job && (cand_ring == ring) && (cand_entry == entry);
      assign hit_rsp = wr_rsp_valid_i && !rsp_job && (rsp_ring == ring) && (rsp_entry == entry)
          && (outstanding_q[ring][entry] != '0);
      assign hit_abort = abort_start_i[ring] && valid_q[ring][entry] && !started_q[ring][entry];
      assign hit_reset = clamp_rise && valid_q[ring][entry] && !started_q[ring][entry];
      assign hit_start = load_job && (load_ring == ring) && (head[ring] == entry);
      assign hit_retire = retire[ring] && (head[ring] == entry);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q[ring][entry]       <= 1'b0;
          dispatched_q[ring][entry]  <= 1'b0;
          done_q[ring][entry]        <= 1'b0;
          forced_q[ring][entry]      <= 1'b0;
          started_q[ring][entry]     <= 1'b0;
          status_q[ring][entry]      <= StOk;
          info_q[ring][entry]        <= '0;
          opcode_q[ring][entry]      <= '0;
          tag_q[ring][entry]         <= '0;
          outstanding_q[ring][entry] <= '0;
          written_q[ring][entry]     <= '0;
          failed_q[ring][entry]      <= '0;
          detected_q[ring][entry]    <= '0;
          cand_errors_q[ring][entry] <= '0;
        end else if (hit_alloc) begin
          valid_q[ring][entry]       <= 1'b1;
          dispatched_q[ring][entry]  <= 1'b0;
          done_q[ring][entry]        <= alloc_i.read_error;
          forced_q[ring][entry]      <= 1'b0;
          started_q[ring][entry]     <= 1'b0;
          status_q[ring][entry]      <= alloc_i.read_error ? ErrDescRead : StOk;
          info_q[ring][entry]        <= '0;
          opcode_q[ring][entry]      <= alloc_i.opcode;
          tag_q[ring][entry]         <= alloc_i.tag;
          outstanding_q[ring][entry] <= '0;
          written_q[ring][entry]     <= '0;
          failed_q[ring][entry]      <= '0;
          detected_q[ring][entry]    <= '0;
          cand_errors_q[ring][entry] <= '0;
        end else begin
          if (hit_retire) valid_q[ring][entry] <= 1'b0;
          if (hit_start) started_q[ring][entry] <= 1'b1;
          if (hit_dispatch) dispatched_q[ring][entry] <= 1'b1;

          // outcome
          if (hit_reset) begin
            forced_q[ring][entry] <= 1'b1;
            done_q[ring][entry]   <= 1'b1;
            status_q[ring][entry] <= ErrEngineReset;
            info_q[ring][entry]   <= '0;
          end else if (hit_abort) begin
            forced_q[ring][entry] <= 1'b1;
            status_q[ring][entry] <= ErrJobAborted;
            info_q[ring][entry]   <= '0;
            if (!dispatched_q[ring][entry] && !hit_dispatch) done_q[ring][entry] <= 1'b1;
            if (hit_done) done_q[ring][entry] <= 1'b1;
          end else begin
            if (hit_done) begin
              done_q[ring][entry] <= 1'b1;
              if (!forced_q[ring][entry]) status_q[ring][entry] <= job_done_i.status;
              if (!forced_q[ring][entry] && (opcode_q[ring][entry] == OpEncode)) begin
                info_q[ring][entry] <= job_done_i.info;
              end
            end
            if (hit_resolve && !forced_q[ring][entry]) begin
              done_q[ring][entry]   <= 1'b1;
              status_q[ring][entry] <= resolve_i.status;
              info_q[ring][entry]   <= resolve_i.info;
            end
          end

          // candidate records
          if (hit_cand && !hit_rsp) begin
            outstanding_q[ring][entry] <= outstanding_q[ring][entry] + 1'b1;
          end else if (hit_rsp && !hit_cand) begin
            outstanding_q[ring][entry] <= outstanding_q[ring][entry] - 1'b1;
          end
          if (hit_cand && cand_rec_i.result.detected) begin
            detected_q[ring][entry] <= detected_q[ring][entry] + 1'b1;
          end
          if (hit_cand && (cand_rec_i.result.status != gsk_pkg::CandOk)) begin
            cand_errors_q[ring][entry] <= cand_errors_q[ring][entry] + 1'b1;
          end
          if (hit_rsp && wr_rsp_i.error) failed_q[ring][entry] <= failed_q[ring][entry] + 1'b1;
          if (hit_rsp && !wr_rsp_i.error) written_q[ring][entry] <= written_q[ring][entry] + 1'b1;
        end
      end

      // Result addresses are datapath state with no reset.
      always_ff @(posedge clk_i) begin
        if (hit_alloc) result_addr_q[ring][entry] <= alloc_i.result_addr;
      end
    end
  end

  // LOG
  gsk_log_event_t log_q;
  logic           log_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
    end else if (rsp_job && wr_rsp_i.error) begin
      log_valid_q     <= 1'b1;
      log_q.code      <= ErrJobWrite;
      log_q.seq_valid <= 1'b1;
      log_q.ring      <= rsp_ring;
      log_q.seq       <= head_seq_q[rsp_ring];
      log_q.info      <= 32'(cpl_prod_i[rsp_ring]);
    end else if (log_ready_i) begin
      log_valid_q <= 1'b0;
    end
  end

  assign log_event_o = log_q;
  assign log_valid_o = log_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_ring_assert
    // Accepted jobs fill the entries between head and next, and nothing else.
    for (genvar entry = 0; entry < Jobs; entry++) begin : gen_entry_assert
      logic [EntryW-1:0] offset;
      assign offset = EntryW'(entry) - head[ring];
      contiguous_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          valid_q[ring][entry] == (InFlightW'(offset) < in_flight[ring]));

      started_is_done_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          started_q[ring][entry] && valid_q[ring][entry] |-> done_q[ring][entry]);

      started_is_head_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          started_q[ring][entry] && valid_q[ring][entry] |-> head[ring] == EntryW'(entry));

      forced_info_zero_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          forced_q[ring][entry] |-> info_q[ring][entry] == '0);
    end

    alloc_into_free_entry_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i && (alloc_i.ring == ring) |-> !valid_q[ring][next_seq_q[ring][EntryW-1:0]]);

    job_write_at_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_write_q[ring] |-> !dropping_q[ring] && valid_q[ring][head[ring]]
        && started_q[ring][head[ring]]);

    retire_done_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire[ring] |-> valid_q[ring][head[ring]] && done_q[ring][head[ring]]);

    in_flight_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight[ring] <= InFlightW'(Jobs));

    head_moves_by_one_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_seq_q[ring] != $past(
        head_seq_q[ring]
    ) |-> head_seq_q[ring] == $past(
        head_seq_q[ring]
    ) + 1'b1);

    record_in_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cpl_prod_inc_o[ring] |-> valid_q[ring][head[ring]] && started_q[ring][head[ring]]
        && done_q[ring][head[ring]]);

    no_record_before_candidates_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_job && (load_ring == ring) |-> outstanding_q[ring][head[ring]] == '0);

    alloc_fits_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i && (alloc_i.ring == ring) |-> in_flight[ring] < InFlightW'(Jobs));

    done_for_live_job_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_done_valid_i && job_done_ready_o && (job_done_i.ring == ring)
        |-> valid_q[ring][job_done_i.seq[EntryW-1:0]]
        && dispatched_q[ring][job_done_i.seq[EntryW-1:0]]
        && !done_q[ring][job_done_i.seq[EntryW-1:0]]);

    cand_for_live_job_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_cand && (cand_ring == ring)
        |-> valid_q[ring][cand_entry] && dispatched_q[ring][cand_entry]
        && !done_q[ring][cand_entry]);
  end

  engine_data_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_data_valid_o && !wr_data_ready_i |=> $stable(
      wr_data_o
  ));

  engine_cmd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_cmd_valid_o && !wr_cmd_ready_i |=> wr_cmd_valid_o && $stable(
      wr_cmd_o
  ));

`endif

  // Immediate forms of the ordering properties, for the bounded proof.
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        assert (in_flight[ring] <= InFlightW'(Jobs));
        if (cpl_prod_inc_o[ring]) assert (valid_q[ring][head[ring]] && started_q[ring][head[ring]]);
        if (retire[ring]) assert (valid_q[ring][head[ring]] && done_q[ring][head[ring]]);
        for (int unsigned entry = 0; entry < Jobs; entry++) begin
          logic [EntryW-1:0] offset;
          offset = EntryW'(entry) - head[ring];
          assert (valid_q[ring][entry] == (InFlightW'(offset) < in_flight[ring]));
          if (started_q[ring][entry] && valid_q[ring][entry]) begin
            assert (head[ring] == EntryW'(entry) && done_q[ring][entry]);
          end
        end
        if (alloc_valid_i && (alloc_i.ring == ring[0])) begin
          assert (!valid_q[ring][next_seq_q[ring][EntryW-1:0]]);
        end
        if (load_job && (load_ring == ring[0])) begin
          assert (head_ready[ring] && !dropping_q[ring] && !job_write_q[ring]);
        end
        if (job_ok[ring]) assert (!dropping_q[ring]);
        if (job_write_q[ring]) begin
          assert (!dropping_q[ring] && valid_q[ring][head[ring]] && started_q[ring][head[ring]]);
        end
      end
    end
  end
`endif

endmodule
