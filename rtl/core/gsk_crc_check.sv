// Gated check of one path's decision at an interleaved CRC bit.
module gsk_crc_check #(
    localparam int unsigned CrcLen = gsk_pkg::DciCrcLen,
    localparam int unsigned NumRnti = gsk_pkg::NumRnti,
    localparam int unsigned RntiW = gsk_pkg::RntiW,
    localparam int unsigned AW = gsk_pkg::AW,
    localparam int unsigned PenaltyW = gsk_pkg::PenaltyW,
    localparam int unsigned CrcGateW = gsk_pkg::CrcGateW
) (
    input  logic [  CrcLen-1:0]            crc_i,        // p_0 in the most significant bit
    input  logic [ NumRnti-1:0]            mask_i,
    input  logic [ NumRnti-1:0][RntiW-1:0] rnti_i,
    input  logic [      AW-1:0]            crc_index_i,  // j
    input  logic                           decision_i,   // hard decision
    input  logic [PenaltyW-1:0]            magnitude_i,  // abs(lambda)
    input  logic [CrcGateW-1:0]            gate_i,
    output logic                           keep_o,
    output logic                           flip_o,       // path takes the other bit
    output logic [ NumRnti-1:0]            mask_o
);

  localparam int unsigned PlainBits = CrcLen - RntiW;  // CRC bits not scrambled by the RNTI

  logic [$clog2(CrcLen)-1:0] position;  // 23 - j, also the RNTI bit for j >= 8
  logic                      expected;
  logic                      scrambled;
  logic [       NumRnti-1:0] want_one;  // RNTIs whose expected bit is 1
  logic [       NumRnti-1:0] agree_mask;
  logic [       NumRnti-1:0] other_mask;
  logic                      agree;
  logic                      other;
  logic                      below_gate;

  assign position  = $clog2(CrcLen)'(CrcLen - 1) - crc_index_i[$clog2(CrcLen)-1:0];
  assign expected  = crc_i[position];
  assign scrambled = crc_index_i >= AW'(PlainBits);

  // EXPECTED BIT PER RNTI
  always_comb begin
    for (int unsigned r = 0; r < NumRnti; r++) begin
      want_one[r] = expected ^ (scrambled && rnti_i[r][position[$clog2(RntiW)-1:0]]);
    end
    agree_mask = mask_i & ~(want_one ^{NumRnti{decision_i}});
    other_mask = mask_i & (want_one ^ {NumRnti{decision_i}});
  end

  // GATE
  // A path with an empty mask cannot take the other bit, even at an unscrambled bit.
  assign agree      = scrambled ? |agree_mask : decision_i == expected;
  assign other      = scrambled ? |other_mask : |mask_i;
  assign below_gate = magnitude_i < PenaltyW'(gate_i);

  assign flip_o     = !agree && other && below_gate;
  assign keep_o     = agree || flip_o;
  assign mask_o     = (scrambled && agree) ? agree_mask : mask_i;

endmodule
