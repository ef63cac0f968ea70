// Field checks of one descriptor, one flag per error code.
module gsk_host_check #(
    parameter gsk_pkg::gsk_cfg_t Cfg = gsk_pkg::GskCfgLarge,
    localparam int unsigned DescWords = 16,
    localparam int unsigned WordW = gsk_host_pkg::WordW,
    localparam int unsigned NumRings = gsk_host_pkg::NumRings,
    localparam int unsigned NumRegions = gsk_pkg::NumRegions,
    localparam int unsigned NumFlags = int'(gsk_host_pkg::FlagCount)
) (
    input  logic [      DescWords-1:0][   WordW-1:0] word_i,
    input  logic                                     ring_i,
    input  logic [     NumRegions-1:0]               region_legal_i,
    input  logic [     NumRegions-1:0][NumRings-1:0] region_ring_mask_i,
    output logic [       NumFlags-1:0]               flags_o,
    output logic [                7:0]               info_word_o,
    output logic [                7:0]               max_a_o,
    output logic [   gsk_pkg::EncAW:0]               enc_k_o,
    output logic [                1:0]               enc_n_pc_o,
    output logic [gsk_pkg::NLog2W-1:0]               enc_n_log2_o
);

  import gsk_host_pkg::*;

  localparam int unsigned BaseW = gsk_pkg::AxiAddrW;
  localparam int unsigned MaxCands = gsk_pkg::MaxCands;
  localparam int unsigned ADecMin = 12;
  localparam int unsigned ADecMax = gsk_pkg::MaxA;
  localparam int unsigned AUplinkMax = 1012;
  localparam int unsigned ACrc6Max = 19;
  localparam int unsigned EncEMax = gsk_pkg::MaxEncE;
  localparam int unsigned SegAMin = 360;
  localparam int unsigned SegEMin = 1088;
  localparam int unsigned NMaxDec = 9;
  localparam int unsigned NMaxUplink = 10;
  localparam int unsigned DciCrcLen = gsk_pkg::DciCrcLen;
  localparam int unsigned Crc6Len = 6;
  localparam int unsigned Crc11Len = 11;
  localparam int unsigned PcBitsCrc6 = 3;

  // FIELDS
  // The limit and RNTI words need no check.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          DescWords-1:0][WordW-1:0] word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [                    7:0]            opcode;
  logic                                      last_of_occasion;
  logic [   gsk_pkg::RegionW-1:0]            region;
  logic [gsk_pkg::CandCountW-1:0]            cand_count;
  logic [                    2:0]            size_count;
  logic [                    3:0]            n_max;
  logic [                    3:0]            list_size;
  logic [   gsk_pkg::NumRnti-1:0]            rnti_valid;
  logic [                   63:0]            table_addr;
  logic [                   63:0]            result_addr;
  logic [     gsk_pkg::EncAW-1:0]            enc_a;
  logic [     gsk_pkg::EncEW-1:0]            enc_e;
  logic                                      enc_loopback;
  logic                                      enc_bit_interleave;

  assign word               = word_i;
  assign opcode             = word[0][7:0];
  assign last_of_occasion   = word[0][8];
  assign region             = word[1][9:8];
  assign cand_count         = word[1][22:16];
  assign size_count         = word[1][26:24];
  assign n_max              = word[2][3:0];
  assign list_size          = word[2][11:8];
  assign rnti_valid         = word[2][19:16];
  assign table_addr         = {word[9], word[8]};
  assign result_addr        = {word[11], word[10]};
  assign enc_a              = word[1][9:0];
  assign enc_e              = word[1][29:16];
  assign enc_loopback       = word[2][0];
  assign enc_bit_interleave = word[2][1];

  // CHECKS
  function automatic logic end_past_limit(input logic [63:0] base, input logic [15:0] bytes);
    logic [BaseW:0] end_address;
    end_address = (BaseW + 1)'(base[BaseW-1:0]) + (BaseW + 1)'(bytes);
    return (base[63:BaseW] != '0) || (end_address[BaseW] && (end_address[BaseW-1:0] != '0));
  endfunction

  logic [       NumFlags-1:0] check_flags;
  logic [                7:0] check_info_word;
  logic [                7:0] max_a;
  logic [   gsk_pkg::EncAW:0] enc_k;
  logic [                1:0] enc_n_pc;
  logic [gsk_pkg::NLog2W-1:0] enc_n_log2;

  always_comb begin
    check_flags     = '0;
    check_info_word = 8'd0;
    max_a           = '0;
    enc_k           = '0;
    enc_n_pc        = '0;
    enc_n_log2      = '0;

    for (int unsigned size = 0; size < gsk_pkg::MaxSizes; size++) begin
      if ((3'(size) < size_count) && (word[4][8*size+:8] > max_a)) max_a = word[4][8*size+:8];
    end

    if (enc_loopback) begin
      enc_k = (gsk_pkg::EncAW + 1)'(enc_a) + (gsk_pkg::EncAW + 1)'(DciCrcLen);
    end else if (enc_a <= gsk_pkg::EncAW'(ACrc6Max)) begin
      enc_k    = (gsk_pkg::EncAW + 1)'(enc_a) + (gsk_pkg::EncAW + 1)'(Crc6Len);
      enc_n_pc = 2'(PcBitsCrc6);
    end else begin
      enc_k = (gsk_pkg::EncAW + 1)'(enc_a) + (gsk_pkg::EncAW + 1)'(Crc11Len);
    end
    enc_n_log2 = gsk_pkg::polar_n_log2(
      enc_k[gsk_pkg::KW+1:0],
      enc_e,
      enc_loopback ? gsk_pkg::NLog2W'(NMaxDec) : gsk_pkg::NLog2W'(NMaxUplink)
    );

    if ((opcode != OpDecode) && (opcode != OpEncode)) begin
      check_flags[FlagOpcode] = 1'b1;
    end else if (opcode == OpDecode) begin
      check_flags[FlagRegion] = !region_legal_i[region];
      check_flags[FlagCandCount] = ((cand_count == '0) && !last_of_occasion)
          || (cand_count > gsk_pkg::CandCountW'(MaxCands));
      check_flags[FlagSizeCount] = (size_count == '0) || (size_count > 3'(gsk_pkg::MaxSizes));
      for (int unsigned size = 0; size < gsk_pkg::MaxSizes; size++) begin
        if ((3'(size) < size_count) && ((word[4][8*size+:8] < 8'(ADecMin))
            || (word[4][8*size+:8] > 8'(ADecMax)))) begin
          check_flags[FlagPayload] = 1'b1;
        end
      end
      check_flags[FlagNMax] = !((n_max == 4'(NMaxDec))
          || ((n_max == 4'(NMaxUplink)) && (Cfg.NMaxLog2 >= NMaxUplink)));
      check_flags[FlagList] = !((list_size == 4'd1) || (list_size == 4'd2)
          || (list_size == 4'd4) || (list_size == 4'd8)) || (32'(list_size) > Cfg.NumPaths);
      check_flags[FlagRnti] = (rnti_valid == '0);
      check_flags[FlagAlignment] = (table_addr[3:0] != '0) || (result_addr[5:0] != '0);
      check_flags[FlagAddress] = end_past_limit(table_addr, 16'(cand_count) << 2) ||
          end_past_limit(result_addr, 16'(cand_count) << EntryBytesLog2);
      check_flags[FlagRing] = !region_ring_mask_i[region][ring_i];
    end else begin
      if (enc_loopback) begin
        check_flags[FlagPayload] = (enc_a < gsk_pkg::EncAW'(ADecMin))
            || (enc_a > gsk_pkg::EncAW'(ADecMax));
      end else begin
        check_flags[FlagPayload] = (enc_a < gsk_pkg::EncAW'(ADecMin))
            || (enc_a > gsk_pkg::EncAW'(AUplinkMax));
      end
      check_flags[FlagE] = (enc_e == '0) || (enc_e > gsk_pkg::EncEW'(EncEMax));
      check_flags[FlagEncConfig] = enc_loopback && enc_bit_interleave;
      check_flags[FlagSegmentation] = !enc_loopback && (enc_a >= gsk_pkg::EncAW'(SegAMin))
          && (enc_e >= gsk_pkg::EncEW'(SegEMin));
      check_flags[FlagAlignment] = (table_addr[3:0] != '0);
      check_flags[FlagAddress] = end_past_limit(table_addr, (16'(enc_a) + 16'd7) >> 3);
      check_flags[FlagN] = (32'(enc_n_log2) > Cfg.NMaxLog2);
      check_flags[FlagKE] = (15'(enc_k) + 15'(enc_n_pc)) > 15'(enc_e);
    end

    // word that holds the first failing field
    if (check_flags[FlagOpcode]) check_info_word = 8'd0;
    else if (|check_flags[FlagSizeCount:FlagRegion]) check_info_word = 8'd1;
    else if (check_flags[FlagPayload]) check_info_word = (opcode == OpDecode) ? 8'd4 : 8'd1;
    else if (|check_flags[FlagRnti:FlagNMax]) check_info_word = 8'd2;
    else if (check_flags[FlagE]) check_info_word = 8'd1;
    else if (check_flags[FlagEncConfig]) check_info_word = 8'd2;
    else if (check_flags[FlagSegmentation]) check_info_word = 8'd1;
    else if (check_flags[FlagAlignment]) begin
      check_info_word = (table_addr[3:0] != '0) ? 8'd8 : 8'd10;
    end else if (check_flags[FlagAddress]) begin
      check_info_word = (opcode == OpEncode) || end_past_limit(table_addr, 16'(cand_count) << 2) ?
          8'd8 : 8'd10;
    end else check_info_word = 8'd1;
  end

  assign flags_o      = check_flags;
  assign info_word_o  = check_info_word;
  assign max_a_o      = max_a;
  assign enc_k_o      = enc_k;
  assign enc_n_pc_o   = enc_n_pc;
  assign enc_n_log2_o = enc_n_log2;

endmodule
