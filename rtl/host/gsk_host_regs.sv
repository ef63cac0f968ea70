// Register file of the host interface: build, control, rings, counters and log access.
module gsk_host_regs #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned NumRings = gsk_host_pkg::NumRings,
    localparam int unsigned AddrW = gsk_pkg::AxilAddrW,
    localparam int unsigned DataW = gsk_pkg::AxilDataW,
    localparam int unsigned BaseW = gsk_pkg::AxiAddrW,
    localparam int unsigned IdxW = gsk_host_pkg::RingIdxW,
    localparam int unsigned Log2W = gsk_host_pkg::RingLog2W,
    localparam int unsigned InFlightW = gsk_host_pkg::InFlightW,
    localparam int unsigned SeqW = gsk_pkg::SeqW,
    localparam int unsigned LogCountW = $clog2(gsk_host_pkg::LogDepth + 1)
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // register bus
    input  logic               wr_valid_i,
    input  logic [  AddrW-1:0] wr_addr_i,
    input  logic [  DataW-1:0] wr_data_i,
    input  logic [DataW/8-1:0] wr_strb_i,
    output logic               wr_hit_o,
    input  logic [  AddrW-1:0] rd_addr_i,
    output logic [  DataW-1:0] rd_data_o,
    output logic               rd_hit_o,

    // control
    output logic                                            scrub_enable_o,
    output logic                                            watchdog_enable_o,
    output logic                             [        31:0] watchdog_limit_o,
    output logic                             [        23:0] scrub_interval_o,
    output gsk_host_pkg::gsk_ecc_inject_t                   ecc_inject_o,
    input  logic                                            ecc_inject_done_i,
    output gsk_host_pkg::gsk_parity_inject_t                parity_inject_o,
    input  logic                                            parity_inject_done_i,
    output logic                                            engine_reset_start_o,
    input  logic                                            engine_reset_busy_i,
    input  logic                                            buffer_init_busy_i,
    input  gsk_pkg::gsk_stream_hold_e                       stream_hold_i,
    // The reserved tuser bits are not shown in STATUS.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gsk_pkg::gsk_llr_user_t                          stream_hold_user_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             [NumRings-1:0] irq_o,

    // rings
    output logic [NumRings-1:0][    BaseW-1:0] desc_base_o,
    output logic [NumRings-1:0][    Log2W-1:0] desc_log2_o,
    output logic [NumRings-1:0][     IdxW-1:0] desc_prod_o,
    output logic [NumRings-1:0][     IdxW-1:0] desc_cons_o,
    output logic [NumRings-1:0][    BaseW-1:0] cpl_base_o,
    output logic [NumRings-1:0][    Log2W-1:0] cpl_log2_o,
    output logic [NumRings-1:0][     IdxW-1:0] cpl_prod_o,
    output logic [NumRings-1:0][     IdxW-1:0] cpl_cons_o,
    output logic [NumRings-1:0]                enable_o,
    output logic [NumRings-1:0]                aborting_o,
    output logic [NumRings-1:0]                abort_start_o,
    input  logic [NumRings-1:0]                desc_cons_inc_i,
    input  logic [NumRings-1:0]                cpl_prod_inc_i,
    input  logic [NumRings-1:0]                fatal_set_i,
    input  logic [NumRings-1:0]                drain_done_i,
    input  logic [NumRings-1:0]                fetch_pending_i,
    input  logic [NumRings-1:0][InFlightW-1:0] in_flight_i,
    input  logic [NumRings-1:0][     SeqW-1:0] next_seq_i,

    // counters
    input logic ecc_corrected_i,
    input logic ecc_uncorrectable_i,
    input logic malformed_cce_i,
    input logic stale_cce_i,
    input logic job_record_i,
    input logic cand_record_i,
    input logic scrub_pass_i,

    // error log
    input  gsk_host_pkg::gsk_log_entry_t                 log_head_i,
    input  logic                         [LogCountW-1:0] log_count_i,
    input  logic                                         log_overflow_i,
    output logic                                         log_pop_o,
    output logic                                         log_overflow_clear_o
);

  import gsk_host_pkg::*;

  // ADDRESS MAP
  localparam logic [AddrW-1:0] AddrBuild0 = 12'h000;
  localparam logic [AddrW-1:0] AddrBuild1 = 12'h004;
  localparam logic [AddrW-1:0] AddrCtrl = 12'h008;
  localparam logic [AddrW-1:0] AddrEngineReset = 12'h00C;
  localparam logic [AddrW-1:0] AddrStatus = 12'h010;
  localparam logic [AddrW-1:0] AddrIrqEnable = 12'h014;
  localparam logic [AddrW-1:0] AddrIrqStatus = 12'h018;
  localparam logic [AddrW-1:0] AddrWatchdog = 12'h020;
  localparam logic [AddrW-1:0] AddrScrub = 12'h024;
  localparam logic [AddrW-1:0] AddrEccInject = 12'h028;
  localparam logic [AddrW-1:0] AddrParityInject = 12'h02C;
  localparam logic [AddrW-1:0] AddrLogStatus = 12'h040;
  localparam logic [AddrW-1:0] AddrLogCode = 12'h044;
  localparam logic [AddrW-1:0] AddrLogInfo = 12'h048;
  localparam logic [AddrW-1:0] AddrLogPop = 12'h04C;
  localparam logic [AddrW-1:0] AddrCntEccCorrected = 12'h060;
  localparam logic [AddrW-1:0] AddrCntEccUncorrectable = 12'h064;
  localparam logic [AddrW-1:0] AddrCntMalformed = 12'h068;
  localparam logic [AddrW-1:0] AddrCntStale = 12'h06C;
  localparam logic [AddrW-1:0] AddrCntJobs = 12'h070;
  localparam logic [AddrW-1:0] AddrCntCandidates = 12'h074;
  localparam logic [AddrW-1:0] AddrCntScrubPasses = 12'h078;

  // ring blocks at 0x100 and 0x140
  localparam logic [AddrW-8:0] RingBlockTag = 5'b00010;

  localparam logic [5:0] RingDescBaseLo = 6'h00;
  localparam logic [5:0] RingDescBaseHi = 6'h04;
  localparam logic [5:0] RingDescSize = 6'h08;
  localparam logic [5:0] RingDescProd = 6'h0C;
  localparam logic [5:0] RingDescCons = 6'h10;
  localparam logic [5:0] RingCplBaseLo = 6'h14;
  localparam logic [5:0] RingCplBaseHi = 6'h18;
  localparam logic [5:0] RingCplSize = 6'h1C;
  localparam logic [5:0] RingCplProd = 6'h20;
  localparam logic [5:0] RingCplCons = 6'h24;
  localparam logic [5:0] RingCtrl = 6'h28;
  localparam logic [5:0] RingStatus = 6'h2C;
  localparam logic [5:0] RingNextSeq = 6'h30;

  // RESET VALUES AND BUILD FIELDS
  localparam logic [31:0] WatchdogReset = 32'h0010_0000;
  localparam logic [23:0] ScrubReset = 24'h00_1000;
  localparam logic [7:0] JobsPerRingField = 8'(JobsPerRing);
  localparam int unsigned EntryLog2 = EntryBytesLog2;
  localparam int unsigned CounterCount = 7;

  localparam logic [31:0] Build0Value = {
    12'h0, 4'(Cfg.NMaxLog2), 8'(Cfg.NumPe), 4'(Cfg.NumCores), 4'(Cfg.NumPaths)
  };
  localparam logic [31:0] Build1Value = {8'h0, JobsPerRingField, 16'(Cfg.BufWords)};

  // WRITE DECODE
  logic [DataW-1:0] write_mask;
  // Only the W1S, W1C and WO bits read this.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DataW-1:0] write_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             wr_ring_block;
  logic             wr_ring;
  logic [      5:0] wr_ring_offset;

  assign write_mask     = gsk_host_pkg::strobe_mask(wr_strb_i);

  assign write_bits     = wr_data_i & write_mask;
  assign wr_ring_block  = (wr_addr_i[AddrW-1:7] == RingBlockTag);
  assign wr_ring        = wr_addr_i[6];
  assign wr_ring_offset = wr_addr_i[5:0];

  function automatic logic [DataW-1:0] merge(input logic [DataW-1:0] old_value,
                                             input logic [DataW-1:0] new_value,
                                             input logic [DataW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  function automatic logic [31:EntryBytesLog2] base_merge(input logic [31:EntryBytesLog2] old_bits,
                                                          input logic [DataW-1:0] new_value,
                                                          input logic [DataW-1:0] mask);
    // The low bits always read zero.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DataW-1:0] merged;
    /* verilator lint_on UNUSEDSIGNAL */
    merged = merge({old_bits, EntryBytesLog2'(0)}, new_value, mask);
    return merged[31:EntryBytesLog2];
  endfunction

  function automatic logic log2_legal(input logic [Log2W-1:0] value);
    return (value >= Log2W'(RingLog2Min)) && (value <= Log2W'(RingLog2Max));
  endfunction

  function automatic logic [IdxW-1:0] index_mask(input logic [Log2W-1:0] log2);
    logic [IdxW-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < IdxW; bit_index++) begin
      mask[bit_index] = (Log2W'(bit_index) < log2);
    end
    return mask;
  endfunction

  // GLOBAL REGISTERS
  logic                      scrub_enable_q;
  logic                      watchdog_enable_q;
  logic               [31:0] watchdog_limit_q;
  logic               [23:0] scrub_interval_q;
  gsk_ecc_inject_t           ecc_inject_q;
  gsk_parity_inject_t        parity_inject_q;
  logic               [ 9:0] irq_enable_q;
  logic                      counter_clear;
  logic                      engine_start;

  logic                      wr_global;
  assign wr_global = wr_valid_i && !wr_ring_block;

  assign counter_clear = wr_global && (wr_addr_i == AddrCtrl) && write_bits[0];
  assign engine_start = wr_global && (wr_addr_i == AddrEngineReset) && write_bits[0]
      && !engine_reset_busy_i;
  assign log_pop_o = wr_global && (wr_addr_i == AddrLogPop) && write_bits[0];
  assign log_overflow_clear_o = wr_global && (wr_addr_i == AddrLogStatus) && write_bits[8];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_enable_q    <= 1'b1;
      watchdog_enable_q <= 1'b0;
      watchdog_limit_q  <= WatchdogReset;
      scrub_interval_q  <= ScrubReset;
      ecc_inject_q      <= '0;
      parity_inject_q   <= '0;
      irq_enable_q      <= '0;
    end else begin
      if (ecc_inject_done_i) begin
        ecc_inject_q.flip_one <= 1'b0;
        ecc_inject_q.flip_two <= 1'b0;
      end
      if (parity_inject_done_i) parity_inject_q.arm <= 1'b0;

      if (wr_global) begin
        unique case (wr_addr_i)
          AddrCtrl: begin
            if (wr_strb_i[0]) begin
              scrub_enable_q    <= wr_data_i[1];
              watchdog_enable_q <= wr_data_i[2];
            end
          end
          AddrIrqEnable: begin
            if (wr_strb_i[0]) irq_enable_q[1:0] <= wr_data_i[1:0];
            if (wr_strb_i[1]) irq_enable_q[9:8] <= wr_data_i[9:8];
          end
          AddrWatchdog: watchdog_limit_q <= merge(watchdog_limit_q, wr_data_i, write_mask);
          AddrScrub: begin
            scrub_interval_q <= 24'(merge({8'h0, scrub_interval_q}, wr_data_i, write_mask));
          end
          AddrEccInject: begin
            if (write_bits[0]) ecc_inject_q.flip_one <= 1'b1;
            if (write_bits[1]) ecc_inject_q.flip_two <= 1'b1;
            if (wr_strb_i[1]) ecc_inject_q.bit_index <= wr_data_i[14:8];
          end
          AddrParityInject: begin
            if (write_bits[0]) parity_inject_q.arm <= 1'b1;
            if (wr_strb_i[1]) parity_inject_q.core_mask <= wr_data_i[9:8];
          end
          default: ;
        endcase
      end
    end
  end

  assign engine_reset_start_o = engine_start;
  assign scrub_enable_o       = scrub_enable_q;
  assign watchdog_enable_o    = watchdog_enable_q;
  assign watchdog_limit_o     = watchdog_limit_q;
  assign scrub_interval_o     = scrub_interval_q;
  assign ecc_inject_o         = ecc_inject_q;
  assign parity_inject_o      = parity_inject_q;

  // COUNTERS
  logic [CounterCount-1:0]       counter_event;
  logic [CounterCount-1:0][31:0] counter_q;

  assign counter_event = {
    scrub_pass_i,
    cand_record_i,
    job_record_i,
    stale_cce_i,
    malformed_cce_i,
    ecc_uncorrectable_i,
    ecc_corrected_i
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int unsigned index = 0; index < CounterCount; index++) begin
        if (counter_clear) begin
          counter_q[index] <= '0;
        end else if (counter_event[index] && (counter_q[index] != '1)) begin
          counter_q[index] <= counter_q[index] + 1'b1;
        end
      end
    end
  end

  // RINGS
  logic [NumRings-1:0][BaseW-1:0] desc_base_q;
  logic [NumRings-1:0][Log2W-1:0] desc_log2_q;
  logic [NumRings-1:0][ IdxW-1:0] desc_prod_q;
  logic [NumRings-1:0][ IdxW-1:0] desc_cons_q;
  logic [NumRings-1:0][BaseW-1:0] cpl_base_q;
  logic [NumRings-1:0][Log2W-1:0] cpl_log2_q;
  logic [NumRings-1:0][ IdxW-1:0] cpl_prod_q;
  logic [NumRings-1:0][ IdxW-1:0] cpl_cons_q;
  logic [NumRings-1:0]            enable_q;
  logic [NumRings-1:0]            aborting_q;
  logic [NumRings-1:0]            host_abort_q;
  logic [NumRings-1:0]            aborted_q;
  logic [NumRings-1:0]            fatal_q;
  logic [NumRings-1:0]            config_error_q;
  logic [NumRings-1:0]            abort_start_q;
  logic [NumRings-1:0]            busy;
  logic [NumRings-1:0]            cpl_pending;
  logic [NumRings-1:0]            irq_q;

  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_ring
    logic            wr_this;
    logic            stopped;
    logic            sizes_legal;
    logic            enable_write;
    logic            abort_write;
    logic [IdxW-1:0] cpl_mask;

    assign wr_this = wr_valid_i && wr_ring_block && (wr_ring == ring);
    assign busy[ring] = (in_flight_i[ring] != '0) || aborting_q[ring];
    assign stopped = !enable_q[ring] && !busy[ring];
    assign sizes_legal = log2_legal(desc_log2_q[ring]) && log2_legal(cpl_log2_q[ring]);
    assign enable_write = wr_this && (wr_ring_offset == RingCtrl) && wr_strb_i[0];
    assign abort_write = enable_write && wr_data_i[1] && !aborting_q[ring];
    assign cpl_mask = index_mask(cpl_log2_q[ring]);
    assign cpl_pending[ring] = ((cpl_prod_q[ring] ^ cpl_cons_q[ring]) & cpl_mask) != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        desc_base_q[ring]    <= '0;
        desc_log2_q[ring]    <= '0;
        desc_prod_q[ring]    <= '0;
        desc_cons_q[ring]    <= '0;
        cpl_base_q[ring]     <= '0;
        cpl_log2_q[ring]     <= '0;
        cpl_prod_q[ring]     <= '0;
        cpl_cons_q[ring]     <= '0;
        enable_q[ring]       <= 1'b0;
        aborting_q[ring]     <= 1'b0;
        host_abort_q[ring]   <= 1'b0;
        aborted_q[ring]      <= 1'b0;
        fatal_q[ring]        <= 1'b0;
        config_error_q[ring] <= 1'b0;
        abort_start_q[ring]  <= 1'b0;
        irq_q[ring]          <= 1'b0;
      end else begin
        abort_start_q[ring] <= 1'b0;
        irq_q[ring] <= (cpl_pending[ring] && irq_enable_q[ring])
            || (fatal_q[ring] && irq_enable_q[8+ring]);

        // host writes
        if (wr_this) begin
          unique case (wr_ring_offset)
            RingDescBaseLo: begin
              if (!enable_q[ring]) begin
                desc_base_q[ring][31:EntryLog2] <=
                    base_merge(desc_base_q[ring][31:EntryLog2], wr_data_i, write_mask);
              end
            end
            RingDescBaseHi: begin
              if (!enable_q[ring] && wr_strb_i[0]) begin
                desc_base_q[ring][BaseW-1:32] <= wr_data_i[BaseW-33:0];
              end
            end
            RingDescSize: begin
              if (!enable_q[ring] && wr_strb_i[0]) desc_log2_q[ring] <= wr_data_i[Log2W-1:0];
            end
            RingDescProd:
            desc_prod_q[ring] <= IdxW'(merge(32'(desc_prod_q[ring]), wr_data_i, write_mask));
            RingDescCons: begin
              if (stopped) begin
                desc_cons_q[ring] <= IdxW'(merge(32'(desc_cons_q[ring]), wr_data_i, write_mask));
              end
            end
            RingCplBaseLo: begin
              if (!enable_q[ring]) begin
                cpl_base_q[ring][31:EntryLog2] <=
                    base_merge(cpl_base_q[ring][31:EntryLog2], wr_data_i, write_mask);
              end
            end
            RingCplBaseHi: begin
              if (!enable_q[ring] && wr_strb_i[0]) begin
                cpl_base_q[ring][BaseW-1:32] <= wr_data_i[BaseW-33:0];
              end
            end
            RingCplSize: begin
              if (!enable_q[ring] && wr_strb_i[0]) cpl_log2_q[ring] <= wr_data_i[Log2W-1:0];
            end
            RingCplProd: begin
              if (stopped) begin
                cpl_prod_q[ring] <= IdxW'(merge(32'(cpl_prod_q[ring]), wr_data_i, write_mask));
              end
            end
            RingCplCons:
            cpl_cons_q[ring] <= IdxW'(merge(32'(cpl_cons_q[ring]), wr_data_i, write_mask));
            RingCtrl: begin
              if (enable_write) begin
                if (!wr_data_i[0]) begin
                  enable_q[ring] <= 1'b0;
                end else if (!aborting_q[ring]) begin
                  if (sizes_legal) begin
                    enable_q[ring]       <= 1'b1;
                    aborted_q[ring]      <= 1'b0;
                    fatal_q[ring]        <= 1'b0;
                    config_error_q[ring] <= 1'b0;
                  end else begin
                    config_error_q[ring] <= 1'b1;
                  end
                end
              end
              if (abort_write) begin
                aborting_q[ring]    <= 1'b1;
                host_abort_q[ring]  <= 1'b1;
                abort_start_q[ring] <= 1'b1;
              end
            end
            RingStatus: begin
              if (write_bits[2]) fatal_q[ring] <= 1'b0;
            end
            default: ;
          endcase
        end

        // hardware events
        if (desc_cons_inc_i[ring]) desc_cons_q[ring] <= desc_cons_q[ring] + 1'b1;
        if (cpl_prod_inc_i[ring]) cpl_prod_q[ring] <= cpl_prod_q[ring] + 1'b1;

        // A fatal stop outranks a host write of ENABLE in the same cycle.
        if (fatal_set_i[ring]) begin
          fatal_q[ring]  <= 1'b1;
          enable_q[ring] <= 1'b0;
          if (!aborting_q[ring]) begin
            aborting_q[ring]    <= 1'b1;
            abort_start_q[ring] <= 1'b1;
            host_abort_q[ring]  <= abort_write;
          end
        end else if (drain_done_i[ring] && aborting_q[ring]) begin
          aborting_q[ring]   <= 1'b0;
          enable_q[ring]     <= 1'b0;
          aborted_q[ring]    <= host_abort_q[ring];
          host_abort_q[ring] <= 1'b0;
        end
      end
    end
  end

  assign desc_base_o   = desc_base_q;
  assign desc_log2_o   = desc_log2_q;
  assign desc_prod_o   = desc_prod_q;
  assign desc_cons_o   = desc_cons_q;
  assign cpl_base_o    = cpl_base_q;
  assign cpl_log2_o    = cpl_log2_q;
  assign cpl_prod_o    = cpl_prod_q;
  assign cpl_cons_o    = cpl_cons_q;
  assign enable_o      = enable_q;
  assign aborting_o    = aborting_q;
  assign abort_start_o = abort_start_q;
  assign irq_o         = irq_q;

  // WRITE HIT
  always_comb begin
    wr_hit_o = 1'b0;
    if (wr_ring_block) begin
      wr_hit_o = (wr_ring_offset <= RingNextSeq) && (wr_ring_offset[1:0] == 2'b00);
    end else begin
      unique case (wr_addr_i)
        AddrBuild0, AddrBuild1, AddrCtrl, AddrEngineReset, AddrStatus, AddrIrqEnable,
        AddrIrqStatus, AddrWatchdog, AddrScrub, AddrEccInject, AddrParityInject, AddrLogStatus,
        AddrLogCode, AddrLogInfo, AddrLogPop, AddrCntEccCorrected, AddrCntEccUncorrectable,
        AddrCntMalformed, AddrCntStale, AddrCntJobs, AddrCntCandidates, AddrCntScrubPasses:
        wr_hit_o = 1'b1;
        default: wr_hit_o = 1'b0;
      endcase
    end
  end

  // READ MUX
  logic       rd_ring_block;
  logic       rd_ring;
  logic [5:0] rd_ring_offset;

  assign rd_ring_block  = (rd_addr_i[AddrW-1:7] == RingBlockTag);
  assign rd_ring        = rd_addr_i[6];
  assign rd_ring_offset = rd_addr_i[5:0];

  always_comb begin
    rd_data_o = '0;
    rd_hit_o  = 1'b1;
    if (rd_ring_block) begin
      unique case (rd_ring_offset)
        RingDescBaseLo: rd_data_o = {desc_base_q[rd_ring][31:EntryLog2], EntryLog2'(0)};
        RingDescBaseHi: rd_data_o = 32'(desc_base_q[rd_ring][BaseW-1:32]);
        RingDescSize: rd_data_o = 32'(desc_log2_q[rd_ring]);
        RingDescProd: rd_data_o = 32'(desc_prod_q[rd_ring]);
        RingDescCons: rd_data_o = 32'(desc_cons_q[rd_ring]);
        RingCplBaseLo: rd_data_o = {cpl_base_q[rd_ring][31:EntryLog2], EntryLog2'(0)};
        RingCplBaseHi: rd_data_o = 32'(cpl_base_q[rd_ring][BaseW-1:32]);
        RingCplSize: rd_data_o = 32'(cpl_log2_q[rd_ring]);
        RingCplProd: rd_data_o = 32'(cpl_prod_q[rd_ring]);
        RingCplCons: rd_data_o = 32'(cpl_cons_q[rd_ring]);
        RingCtrl: rd_data_o = {30'h0, aborting_q[rd_ring], enable_q[rd_ring]};
        RingStatus: begin
          rd_data_o = {
            20'h0,
            4'(in_flight_i[rd_ring]),
            3'h0,
            fetch_pending_i[rd_ring],
            config_error_q[rd_ring],
            fatal_q[rd_ring],
            aborted_q[rd_ring],
            busy[rd_ring]
          };
        end
        RingNextSeq: rd_data_o = 32'(next_seq_i[rd_ring]);
        default: rd_hit_o = 1'b0;
      endcase
    end else begin
      unique case (rd_addr_i)
        AddrBuild0: rd_data_o = Build0Value;
        AddrBuild1: rd_data_o = Build1Value;
        AddrCtrl: rd_data_o = {29'h0, watchdog_enable_q, scrub_enable_q, 1'b0};
        AddrEngineReset: rd_data_o = {31'h0, engine_reset_busy_i};
        AddrStatus:
        rd_data_o = {
          4'h0,
          stream_hold_user_i.occasion,
          stream_hold_user_i.cce,
          6'h0,
          stream_hold_user_i.region,
          1'b0,
          stream_hold_i,
          2'h0,
          buffer_init_busy_i,
          engine_reset_busy_i
        };
        AddrIrqEnable: rd_data_o = 32'(irq_enable_q);
        AddrIrqStatus: rd_data_o = {22'h0, fatal_q, 6'h0, cpl_pending};
        AddrWatchdog: rd_data_o = watchdog_limit_q;
        AddrScrub: rd_data_o = 32'(scrub_interval_q);
        AddrEccInject: begin
          rd_data_o = {
            17'h0, ecc_inject_q.bit_index, 6'h0, ecc_inject_q.flip_two, ecc_inject_q.flip_one
          };
        end
        AddrParityInject: begin
          rd_data_o = {22'h0, parity_inject_q.core_mask, 7'h0, parity_inject_q.arm};
        end
        AddrLogStatus: rd_data_o = {23'h0, log_overflow_i, 4'h0, 4'(log_count_i)};
        AddrLogCode: begin
          rd_data_o = {
            log_head_i.seq,
            2'h0,
            log_head_i.seq_valid,
            log_head_i.ring,
            log_head_i.source,
            log_head_i.code
          };
        end
        AddrLogInfo: rd_data_o = log_head_i.info;
        AddrLogPop: rd_data_o = '0;
        AddrCntEccCorrected: rd_data_o = counter_q[0];
        AddrCntEccUncorrectable: rd_data_o = counter_q[1];
        AddrCntMalformed: rd_data_o = counter_q[2];
        AddrCntStale: rd_data_o = counter_q[3];
        AddrCntJobs: rd_data_o = counter_q[4];
        AddrCntCandidates: rd_data_o = counter_q[5];
        AddrCntScrubPasses: rd_data_o = counter_q[6];
        default: rd_hit_o = 1'b0;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar ring = 0; ring < NumRings; ring++) begin : gen_ring_assert
    enable_needs_legal_size_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        enable_q[ring]
    ) |-> log2_legal(
        desc_log2_q[ring]
    ) && log2_legal(
        cpl_log2_q[ring]
    ));

    fatal_stops_ring_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fatal_set_i[ring] |=> !enable_q[ring] && fatal_q[ring] && aborting_q[ring]);

    no_config_change_enabled_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) enable_q[ring] && $past(
        enable_q[ring]
    ) |-> $stable(
        desc_base_q[ring]
    ) && $stable(
        desc_log2_q[ring]
    ) && $stable(
        cpl_base_q[ring]
    ) && $stable(
        cpl_log2_q[ring]
    ));

    cons_moves_only_when_enabled_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        desc_cons_inc_i[ring] |-> enable_q[ring] && !aborting_q[ring]);
  end
`endif

endmodule
