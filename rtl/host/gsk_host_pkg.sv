// Types and codes private to the host interface and its neighbours.
package gsk_host_pkg;

  // RINGS
  localparam int unsigned NumRings = 2;
  localparam int unsigned RingUrgent = 0;
  localparam int unsigned JobsPerRing = 8;
  localparam int unsigned EntryW = $clog2(JobsPerRing);
  localparam int unsigned InFlightW = EntryW + 1;
  localparam int unsigned RingIdxW = 12;
  localparam int unsigned RingLog2W = 4;
  localparam int unsigned RingLog2Min = 1;
  localparam int unsigned RingLog2Max = 12;
  localparam int unsigned EntryBytesLog2 = 6;  // 64-byte ring entries and records
  localparam int unsigned EntryBeats = 4;
  localparam int unsigned WordW = 32;

  // STATUS AND ERROR CODES
  localparam int unsigned StatusW = 8;
  typedef enum logic [StatusW-1:0] {
    StOk                = 8'h00,
    StLlrError          = 8'h01,
    StParityError       = 8'h02,
    StAborted           = 8'h03,
    StTimeout           = 8'h04,
    StWithdrawn         = 8'h05,
    ErrBadOpcode        = 8'h10,
    ErrBadRegion        = 8'h11,
    ErrBadCandCount     = 8'h12,
    ErrBadSizeCount     = 8'h13,
    ErrBadPayloadSize   = 8'h14,
    ErrBadNMax          = 8'h15,
    ErrBadListSize      = 8'h16,
    ErrBadRntiMask      = 8'h17,
    ErrBadE             = 8'h18,
    ErrBadEncConfig     = 8'h19,
    ErrBadSegmentation  = 8'h1A,
    ErrBadAlignment     = 8'h1B,
    ErrBadAddress       = 8'h1C,
    ErrBadN             = 8'h1D,
    ErrBadAggLevel      = 8'h1E,
    ErrBadCceRange      = 8'h1F,
    ErrBadCceAlign      = 8'h20,
    ErrBadKE            = 8'h21,
    ErrBadTermination   = 8'h22,  // reserved, no longer raised
    ErrBadRing          = 8'h23,
    ErrDescRead         = 8'h28,
    ErrTableRead        = 8'h29,
    ErrPayloadRead      = 8'h2A,
    ErrCandWrite        = 8'h2B,
    ErrJobWrite         = 8'h2C,
    ErrJobAborted       = 8'h30,
    ErrEngineReset      = 8'h31,
    ErrWatchdog         = 8'h32,
    ErrStaleOccasion    = 8'h33,
    LogMalformedCce     = 8'h40,
    LogStaleCce         = 8'h41,
    LogEccUncorrectable = 8'h42,
    LogParity           = 8'h43
  } gsk_status_e;

  // Job-level codes at or above this one outrank a candidate-record write error.
  localparam logic [StatusW-1:0] StatusRuntimeFirst = 8'h30;

  // DESCRIPTOR CHECKS
  // Flag order is the order of the error codes, starting at ErrBadOpcode.
  typedef enum logic [4:0] {
    FlagOpcode,
    FlagRegion,
    FlagCandCount,
    FlagSizeCount,
    FlagPayload,
    FlagNMax,
    FlagList,
    FlagRnti,
    FlagE,
    FlagEncConfig,
    FlagSegmentation,
    FlagAlignment,
    FlagAddress,
    FlagN,
    FlagAggLevel,
    FlagCceRange,
    FlagCceAlign,
    FlagKE,
    FlagReserved,  // code 0x22, never set
    FlagRing,
    FlagCount
  } flag_e;

  // OPCODES
  localparam logic [7:0] OpDecode = 8'h01;
  localparam logic [7:0] OpEncode = 8'h02;

  // ERROR LOG
  localparam int unsigned LogDepth = 8;
  localparam int unsigned LogSourceW = 4;
  localparam int unsigned NumLogSources = 4;  // log inputs, the host first
  localparam int unsigned SourceHost = 0;
  localparam int unsigned SourceIngest = 1;
  localparam int unsigned SourceRecovery = 3;
  localparam int unsigned SourceEncoder = 4;
  // SOURCE of each log input in priority order. SOURCE 2 is not used, so software that
  // decodes the field keeps its numbers.
  localparam logic [NumLogSources-1:0][LogSourceW-1:0] LogSourceIds = {
    LogSourceW'(SourceEncoder),
    LogSourceW'(SourceRecovery),
    LogSourceW'(SourceIngest),
    LogSourceW'(SourceHost)
  };

  typedef struct packed {
    logic [StatusW-1:0]       code;
    logic                     seq_valid;
    logic                     ring;
    logic [gsk_pkg::SeqW-1:0] seq;
    logic [WordW-1:0]         info;
  } gsk_log_event_t;

  typedef struct packed {
    logic [StatusW-1:0]       code;
    logic [LogSourceW-1:0]    source;
    logic                     seq_valid;
    logic                     ring;
    logic [gsk_pkg::SeqW-1:0] seq;
    logic [WordW-1:0]         info;
  } gsk_log_entry_t;

  // JOB COMPLETION FROM THE SCHEDULER
  // Sent once per dispatched job, after its last candidate record.
  typedef struct packed {
    logic                     ring;
    logic [gsk_pkg::SeqW-1:0] seq;
    logic [StatusW-1:0]       status;
    logic [15:0]              info;    // cycle count of an encode job
  } gsk_job_done_t;

  // ENCODE JOB
  typedef struct packed {
    logic                         ring;
    logic [gsk_pkg::SeqW-1:0]     seq;
    logic [gsk_pkg::JobTagW-1:0]  tag;
    logic                         loopback;        // downlink CRC24C with RNTI
    logic                         bit_interleave;
    logic [gsk_pkg::EncAW-1:0]    a;
    logic [gsk_pkg::EncAW:0]      k;
    logic [1:0]                   n_pc;
    logic [gsk_pkg::EncEW-1:0]    e;
    logic [gsk_pkg::NLog2W-1:0]   n_log2;
    gsk_pkg::gsk_rm_mode_e        mode;
    logic [gsk_pkg::RntiW-1:0]    rnti;
    logic [gsk_pkg::AxiAddrW-1:0] payload_addr;
  } gsk_enc_job_t;

  // TEST INJECTION
  typedef struct packed {
    logic       flip_one;
    logic       flip_two;
    logic [6:0] bit_index;
  } gsk_ecc_inject_t;

  typedef struct packed {
    logic                         arm;
    logic [gsk_pkg::MaxCores-1:0] core_mask;
  } gsk_parity_inject_t;

  // HOST-INTERNAL HANDOFFS BETWEEN FETCH AND TRACKER
  typedef struct packed {
    logic                         ring;
    logic [7:0]                   opcode;
    logic [gsk_pkg::JobTagW-1:0]  tag;
    logic [gsk_pkg::AxiAddrW-1:0] result_addr;
    logic                         read_error;
  } gsk_alloc_t;

  typedef struct packed {
    logic               ring;
    logic [EntryW-1:0]  entry;
    logic [StatusW-1:0] status;
    logic [15:0]        info;
  } gsk_resolve_t;

  // AGGREGATION LEVELS
  typedef struct packed {
    logic                    legal;
    logic [gsk_pkg::AlW-1:0] log2;
  } level_code_t;

  // 1, 2, 4, 8 or 16, as a candidate's AGG_LEVEL gives it
  function automatic level_code_t level_code(input logic [7:0] level);
    level_code = '{legal: 1'b1, log2: '0};
    unique case (level)
      8'd1:    level_code.log2 = gsk_pkg::AlW'(0);
      8'd2:    level_code.log2 = gsk_pkg::AlW'(1);
      8'd4:    level_code.log2 = gsk_pkg::AlW'(2);
      8'd8:    level_code.log2 = gsk_pkg::AlW'(3);
      8'd16:   level_code.log2 = gsk_pkg::AlW'(4);
      default: level_code.legal = 1'b0;
    endcase
  endfunction

  // AXI4-Lite byte strobes as a bit mask
  function automatic logic [gsk_pkg::AxilDataW-1:0] strobe_mask(
      input logic [gsk_pkg::AxilDataW/8-1:0] strobe);
    for (int unsigned byte_index = 0; byte_index < gsk_pkg::AxilDataW / 8; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{strobe[byte_index]}};
    end
  endfunction

endpackage
