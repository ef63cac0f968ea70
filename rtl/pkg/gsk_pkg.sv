// Build configuration and the types shared between Gresik-SCL units.
package gsk_pkg;

  // BUILD CONFIGURATION
  typedef struct packed {
    int unsigned NumPaths;  // list size L
    int unsigned NumCores;
    int unsigned NumPe;  // processing elements per path
    int unsigned NMaxLog2;  // largest code, log2
    int unsigned BufWords;  // candidate buffer depth
  } gsk_cfg_t;

  // Not every build or unit uses every constant of this package.
  /* verilator lint_off UNUSEDPARAM */
  localparam gsk_cfg_t GskCfgLarge = '{
      NumPaths: 8,
      NumCores: 2,
      NumPe: 64,
      NMaxLog2: 10,
      BufWords: 2048
  };

  localparam gsk_cfg_t GskCfgSmall = '{
      NumPaths: 4,
      NumCores: 1,
      NumPe: 16,
      NMaxLog2: 9,
      BufWords: 512
  };

  // Layout and gate-level simulation of units that are too large whole.
  localparam gsk_cfg_t GskCfgReduced = '{
      NumPaths: 2,
      NumCores: 1,
      NumPe: 4,
      NMaxLog2: 7,
      BufWords: 128
  };

  // Build selected for the top level and the flows.
`ifdef GSK_BUILD_SMALL
  localparam gsk_cfg_t GskCfgBuild = GskCfgSmall;
`else
  localparam gsk_cfg_t GskCfgBuild = GskCfgLarge;
`endif

  // DERIVED SIZES
  // Each function reads one field of the configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned cfg_n_max(gsk_cfg_t cfg);
    return 1 << cfg.NMaxLog2;
  endfunction

  function automatic int unsigned cfg_path_w(gsk_cfg_t cfg);
    return (cfg.NumPaths > 1) ? $clog2(cfg.NumPaths) : 1;
  endfunction

  function automatic int unsigned cfg_core_w(gsk_cfg_t cfg);
    return (cfg.NumCores > 1) ? $clog2(cfg.NumCores) : 1;
  endfunction

  function automatic int unsigned cfg_buf_addr_w(gsk_cfg_t cfg);
    return $clog2(cfg.BufWords);
  endfunction

  // Recovered LLRs moved into a channel slot per cycle.
  function automatic int unsigned cfg_chan_row_llrs(gsk_cfg_t cfg);
    return 2 * cfg.NumPe;
  endfunction

  function automatic int unsigned cfg_chan_rows(gsk_cfg_t cfg);
    return cfg_n_max(cfg) / cfg_chan_row_llrs(cfg);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // BUILD-INDEPENDENT LIMITS
  localparam int unsigned MaxPaths = 8;
  localparam int unsigned MaxPathW = 3;
  localparam int unsigned MaxCores = 2;
  localparam int unsigned NMaxLog2Max = 10;
  localparam int unsigned NLog2W = 4;
  localparam int unsigned NIndexW = 11;  // leaf index 0..N inclusive
  localparam int unsigned NumRegions = 4;
  localparam int unsigned RegionW = 2;
  localparam int unsigned NumRnti = 4;
  localparam int unsigned RntiW = 16;
  localparam int unsigned MaxCands = 64;
  localparam int unsigned CandW = 6;
  localparam int unsigned CandCountW = 7;
  localparam int unsigned MaxSizes = 4;  // payload sizes per decode job
  localparam int unsigned SizeW = 2;
  localparam int unsigned MaxA = 140;  // downlink payload bits
  localparam int unsigned AW = 8;
  localparam int unsigned MaxK = 164;  // payload plus CRC bits
  localparam int unsigned KW = 8;
  localparam int unsigned DciCrcLen = 24;
  localparam int unsigned DciRntiCrcBits = 16;
  localparam int unsigned MaxDecE = 1728;  // aggregation level 16
  localparam int unsigned DecEW = 11;
  localparam int unsigned MaxEncE = 8192;
  localparam int unsigned EncEW = 14;
  localparam int unsigned EncAW = 10;
  localparam int unsigned AlW = 3;  // log2 of the aggregation level, 0..4
  localparam int unsigned CceW = 8;
  localparam int unsigned ListW = 2;  // log2 of the descriptor list size

  // FIXED-POINT FORMATS
  localparam int unsigned InLlrW = 8;
  localparam int unsigned ChanLlrW = 6;
  localparam int unsigned RecLlrW = 7;
  localparam int unsigned IntLlrW = 8;
  localparam int unsigned MetricW = 16;
  localparam int unsigned PenaltyW = 17;
  localparam int unsigned OffsetW = 24;
  localparam int signed ChanLlrMax = 31;
  localparam int signed RecLlrMax = 63;
  localparam int unsigned ScaleW = 16;  // LLR scale S, at most 63 N
  localparam int signed IntLlrMax = 127;
  localparam logic [OffsetW-1:0] MetricNone = '1;  // inactive path

  // LLR STREAM AND CANDIDATE BUFFER
  localparam int unsigned LlrPerBeat = 16;
  localparam int unsigned BeatsPerCce = 7;
  localparam int unsigned LlrPerCce = 108;
  localparam int unsigned WordsPerCce = 8;
  localparam int unsigned BufDataW = LlrPerBeat * ChanLlrW;  // 96
  localparam int unsigned BufCheckW = 8;
  localparam int unsigned BufWordW = BufDataW + BufCheckW;  // 104
  localparam int unsigned OccW = 8;  // region occasion counter
  localparam int unsigned OccTagW = 4;  // low counter bits carried in tuser
  localparam int unsigned LlrUserW = 16;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned cfg_cce_slots(gsk_cfg_t cfg);
    return cfg.BufWords / WordsPerCce;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // tuser of the LLR stream
  typedef struct packed {
    logic [1:0] reserved;
    logic [OccTagW-1:0] occasion;
    logic [CceW-1:0] cce;
    logic [RegionW-1:0] region;
  } gsk_llr_user_t;

  // STATUS.STREAM_HOLD
  typedef enum logic [2:0] {
    StreamHoldNone      = 3'd0,
    StreamHoldNewer     = 3'd1,
    StreamHoldValidSlot = 3'd2,
    StreamHoldReset     = 3'd3,
    StreamHoldBuffer    = 3'd4
  } gsk_stream_hold_e;

  // AXI PARAMETERS
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiMaxReads = 8;
  localparam int unsigned AxiMaxBurst = 16;
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned CwDataW = 64;
  localparam int unsigned CwUserW = 17;  // job tag and abort flag

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespExokay = 2'b01,
    AxiRespSlverr = 2'b10,
    AxiRespDecerr = 2'b11
  } gsk_axi_resp_e;

  // AXI4 MANAGER BUNDLES
  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [3:0]          cache;
    logic [2:0]          prot;
  } gsk_axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } gsk_axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } gsk_axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } gsk_axi_r_t;

  typedef struct packed {
    gsk_axi_ax_t aw;
    logic        aw_valid;
    gsk_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    gsk_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } gsk_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    gsk_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    gsk_axi_r_t r;
    logic       r_valid;
  } gsk_axi_rsp_t;

  // AXI4-LITE SUBORDINATE BUNDLES
  typedef struct packed {
    logic [AxilAddrW-1:0]   aw_addr;
    logic [2:0]             aw_prot;
    logic                   aw_valid;
    logic [AxilDataW-1:0]   w_data;
    logic [AxilDataW/8-1:0] w_strb;
    logic                   w_valid;
    logic                   b_ready;
    logic [AxilAddrW-1:0]   ar_addr;
    logic [2:0]             ar_prot;
    logic                   ar_valid;
    logic                   r_ready;
  } gsk_axil_req_t;

  typedef struct packed {
    logic                 aw_ready;
    logic                 w_ready;
    logic [1:0]           b_resp;
    logic                 b_valid;
    logic                 ar_ready;
    logic [AxilDataW-1:0] r_data;
    logic [1:0]           r_resp;
    logic                 r_valid;
  } gsk_axil_rsp_t;

  // DMA CLIENT PORT
  // A client request is split into bursts of at most AxiMaxBurst beats that never cross
  // 4 KiB. All bursts of one read request share one ID, so its beats return in order.
  localparam int unsigned DmaBeatsW = 9;  // up to 256 beats a request
  localparam int unsigned DmaTagW = 4;
  localparam int unsigned NumDmaClients = 2;
  localparam int unsigned DmaClientHost = 0;
  localparam int unsigned DmaClientEncoder = 1;

  typedef struct packed {
    logic [AxiAddrW-1:0]  addr;
    logic [DmaBeatsW-1:0] beats;
    logic [DmaTagW-1:0]   tag;
  } gsk_dma_cmd_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [DmaTagW-1:0]  tag;
    logic                last;   // last beat of the request
    logic                error;  // any burst of the request answered SLVERR or DECERR
  } gsk_dma_rdata_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } gsk_dma_wdata_t;

  typedef struct packed {
    logic [DmaTagW-1:0] tag;
    logic               error;
  } gsk_dma_wrsp_t;

  typedef struct packed {
    gsk_dma_cmd_t   rd_cmd;
    logic           rd_cmd_valid;
    logic           rd_data_ready;
    gsk_dma_cmd_t   wr_cmd;
    logic           wr_cmd_valid;
    gsk_dma_wdata_t wr_data;
    logic           wr_data_valid;
    logic           wr_rsp_ready;
    logic           orphan;         // drop every outstanding read of this client
  } gsk_dma_req_t;

  typedef struct packed {
    logic           rd_cmd_ready;
    gsk_dma_rdata_t rd_data;
    logic           rd_data_valid;
    logic           wr_cmd_ready;
    logic           wr_data_ready;
    gsk_dma_wrsp_t  wr_rsp;
    logic           wr_rsp_valid;
  } gsk_dma_rsp_t;

  // CORESET REGIONS
  typedef enum logic [1:0] {
    RegSize2 = 2'd0,
    RegSize3 = 2'd1,
    RegSize6 = 2'd2
  } gsk_reg_size_e;

  typedef struct packed {
    logic [CceW-1:0] base_slot;         // first CCE slot in the candidate buffer
    logic [CceW-1:0] cce_count;
    logic [1:0]      duration;          // symbols, 1 to 3
    logic            interleaved;
    gsk_reg_size_e   bundle_size;
    gsk_reg_size_e   interleaver_size;
    logic [8:0]      shift_index;
  } gsk_region_cfg_t;

  // JOBS
  typedef enum logic [1:0] {
    RmRepeat   = 2'd0,
    RmPuncture = 2'd1,
    RmShorten  = 2'd2
  } gsk_rm_mode_e;

  typedef struct packed {
    logic [CceW-1:0] start_cce;
    logic [AlW-1:0]  al_log2;
  } gsk_cand_t;

  localparam int unsigned SeqW = 16;
  localparam int unsigned JobTagW = 16;
  localparam int unsigned FactorW = 8;  // BASE_FACTOR, SLOPE_FACTOR and GATE_FACTOR
  localparam int unsigned CrcGateW = 7;  // abs(lambda) below the gate flips a CRC bit
  localparam int unsigned CrcGateMax = IntLlrMax;
  localparam int unsigned LimitFraction = 8;  // the limit counts 1/256 metric units

  typedef struct packed {
    logic                          ring;              // 0 urgent, 1 normal
    logic [SeqW-1:0]               seq;
    logic [JobTagW-1:0]            tag;
    logic [RegionW-1:0]            region;
    logic [OccW-1:0]               occasion;
    logic                          last_of_occasion;
    logic [CandCountW-1:0]         num_cands;
    gsk_cand_t [MaxCands-1:0]      cands;
    logic [SizeW:0]                num_sizes;
    logic [MaxSizes-1:0][AW-1:0]   sizes;             // payload bits A
    logic                          n_max_log2_ten;    // 1: n_max 10, 0: n_max 9
    logic [NumRnti-1:0]            rnti_valid;
    logic [NumRnti-1:0][RntiW-1:0] rnti;
    logic [ListW-1:0]              list_log2;
    logic                          limit_enable;
    logic [FactorW-1:0]            base_factor;
    logic [FactorW-1:0]            slope_factor;
    logic [FactorW-1:0]            gate_factor;
    logic [AxiAddrW-1:0]           result_addr;
  } gsk_dec_job_t;

  // CANDIDATE RESULTS
  typedef enum logic [2:0] {
    CandOk          = 3'd0,
    CandLlrError    = 3'd1,
    CandParityError = 3'd2,
    CandAborted     = 3'd3,
    CandTimeout     = 3'd4,
    CandWithdrawn   = 3'd5
  } gsk_cand_status_e;

  localparam int unsigned CyclesW = 16;

  typedef struct packed {
    gsk_cand_status_e                 status;
    logic                             detected;
    logic [SizeW-1:0]                 size_index;
    logic [MaxA-1:0]                  payload;        // a_0 at bit 0
    logic [1:0]                       rnti_index;
    logic [OffsetW-1:0]               metric;
    logic [MaxPaths-1:0][OffsetW-1:0] path_metrics;
    logic [MaxPathW-1:0]              selected_path;
    logic [CyclesW-1:0]               cycles;
    logic [NIndexW-1:0]               et_index;
  } gsk_cand_result_t;

  typedef struct packed {
    logic             ring;
    logic [SeqW-1:0]  seq;
    logic [CandW-1:0] cand;
    gsk_cand_result_t result;
  } gsk_cand_rec_t;

  // DECODER TASKS
  localparam int unsigned TaskTagW = 8;

  typedef struct packed {
    logic [TaskTagW-1:0]           tag;
    logic                          chan_slot;
    logic                          plan_slot;
    logic [NLog2W-1:0]             n_log2;
    logic [KW-1:0]                 k;
    logic [AW-1:0]                 a;
    logic [ListW-1:0]              list_log2;
    logic [NumRnti-1:0]            rnti_valid;
    logic [NumRnti-1:0][RntiW-1:0] rnti;
    logic [ScaleW-1:0]             scale;         // LLR scale S of the channel slot
    logic                          limit_enable;
    logic [FactorW-1:0]            base_factor;
    logic [FactorW-1:0]            slope_factor;
    logic [FactorW-1:0]            gate_factor;
  } gsk_task_t;

  typedef enum logic [1:0] {
    TaskDone      = 2'd0,
    TaskParity    = 2'd1,
    TaskCancelled = 2'd2
  } gsk_task_status_e;

  typedef struct packed {
    logic [TaskTagW-1:0]              tag;
    gsk_task_status_e                 status;
    logic                             detected;
    logic [MaxA-1:0]                  payload;
    logic [1:0]                       rnti_index;
    logic [OffsetW-1:0]               metric;
    logic [MaxPaths-1:0][OffsetW-1:0] path_metrics;
    logic [MaxPathW-1:0]              selected_path;
    logic [CyclesW-1:0]               cycles;
    logic [NIndexW-1:0]               et_index;
  } gsk_task_result_t;

  // PLANNER AND PLAN SLOTS
  typedef enum logic [2:0] {
    NodeRate0 = 3'd0,
    NodeRep   = 3'd1,
    NodeRate1 = 3'd2,
    NodeSpc   = 3'd3,
    NodeInfo  = 3'd4,  // information leaf
    NodeCrc   = 3'd5   // CRC leaf
  } gsk_node_kind_e;

  localparam int unsigned MaxNodes = 512;
  localparam int unsigned NodeAddrW = 9;

  typedef struct packed {
    gsk_node_kind_e     kind;
    logic               rep_crc;    // REP whose last leaf is a CRC bit
    logic [NLog2W-1:0]  size_log2;
    logic [NIndexW-2:0] leaf;       // first leaf index
    logic [KW-1:0]      info;       // decoding-order index of its first information bit
    logic               last;
  } gsk_node_t;

  // One entry per information bit in decoding order.
  typedef struct packed {
    logic                 is_crc;
    logic [AW-1:0]        index;   // payload bit a_i, or CRC bit p_j
    logic [DciCrcLen-1:0] row;     // CRC check row of a payload bit
  } gsk_info_t;

  typedef struct packed {
    logic [NLog2W-1:0]    n_log2;
    logic [KW-1:0]        k;
    logic [AW-1:0]        a;
    logic [NodeAddrW:0]   num_nodes;
    logic [DciCrcLen-1:0] crc_init;   // CRC of the 24 leading ones
  } gsk_plan_hdr_t;

  typedef enum logic [1:0] {
    PlanWrHeader = 2'd0,
    PlanWrNode   = 2'd1,
    PlanWrInfo   = 2'd2
  } gsk_plan_wr_sel_e;

  typedef struct packed {
    logic                 slot;
    gsk_plan_wr_sel_e     sel;
    logic [NodeAddrW-1:0] addr;
    gsk_plan_hdr_t        header;
    gsk_node_t            node;
    gsk_info_t            info;
  } gsk_plan_wr_t;

  typedef struct packed {
    logic [MaxCores-1:0] core;    // one-hot
    logic                slot;
    logic [NLog2W-1:0]   n_log2;
    logic [KW-1:0]       k;
    logic [AW-1:0]       a;
    logic [DecEW-1:0]    e;
    gsk_rm_mode_e        mode;
  } gsk_plan_req_t;

  // RATE RECOVERY
  typedef struct packed {
    gsk_region_cfg_t     region;
    logic [CceW-1:0]     start_cce;
    logic [AlW-1:0]      al_log2;
    logic [DecEW-1:0]    e;
    logic [NLog2W-1:0]   n_log2;
    gsk_rm_mode_e        mode;
    logic [MaxCores-1:0] core;       // one-hot
    logic                slot;
  } gsk_rr_req_t;

  typedef struct packed {
    logic              llr_error;  // uncorrectable ECC error on a gather read
    logic [ScaleW-1:0] scale;      // LLR scale S of the copied slot
  } gsk_rr_rsp_t;

  // Candidate buffer read port, in-order responses.
  typedef struct packed {logic [10:0] addr;} gsk_buf_rd_req_t;

  typedef struct packed {
    logic [LlrPerBeat-1:0][ChanLlrW-1:0] data;
    logic                                uncorrectable;
  } gsk_buf_rd_rsp_t;

  // CODE LENGTH SELECTION
  // TS 38.212 section 5.3.1.2 with n_min 5 and a minimum rate of 1/8.
  function automatic logic [NLog2W-1:0] polar_n_log2(
      input logic [KW+1:0] k, input logic [EncEW-1:0] e, input logic [NLog2W-1:0] n_max_log2);
    logic [ NLog2W:0] ceil_log2_e;
    logic [ NLog2W:0] ceil_log2_8k;
    logic [ NLog2W:0] n1;
    logic [ NLog2W:0] n;
    logic [EncEW+4:0] sixteen_e;
    logic [EncEW+4:0] nine_pow;
    ceil_log2_e = '0;
    for (int unsigned bit_index = 0; bit_index <= EncEW; bit_index++) begin
      if ((EncEW + 1)'(e) > ((EncEW + 1)'(1) << bit_index))
        ceil_log2_e = (NLog2W + 1)'(bit_index + 1);
    end
    ceil_log2_8k = 3;
    for (int unsigned bit_index = 0; bit_index <= KW + 1; bit_index++) begin
      if ((KW + 2)'(k) > ((KW + 2)'(1) << bit_index)) ceil_log2_8k = (NLog2W + 1)'(bit_index + 4);
    end
    sixteen_e = (EncEW + 5)'(e) << 4;
    nine_pow  = (EncEW + 5)'(9) << ceil_log2_e;
    if (sixteen_e <= nine_pow && ((EncEW + 5)'(k) << 4) < (EncEW + 5)'(9) * (EncEW + 5)'(e)) begin
      n1 = ceil_log2_e - 1;
    end else begin
      n1 = ceil_log2_e;
    end
    n = n1;
    if (ceil_log2_8k < n) n = ceil_log2_8k;
    if ((NLog2W + 1)'(n_max_log2) < n) n = (NLog2W + 1)'(n_max_log2);
    if (n < 5) n = 5;
    return n[NLog2W-1:0];
  endfunction

  // Rate-matching mode of TS 38.212 section 5.4.1.1.
  function automatic gsk_rm_mode_e polar_rm_mode(input logic [KW+1:0] k, input logic [EncEW-1:0] e,
                                                 input logic [NLog2W-1:0] n_log2);
    if ((EncEW + 1)'(e) >= ((EncEW + 1)'(1) << n_log2)) return RmRepeat;
    if (((EncEW + 5)'(k) << 4) <= (EncEW + 5)'(7) * (EncEW + 5)'(e)) return RmPuncture;
    return RmShorten;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
