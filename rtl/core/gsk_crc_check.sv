// Check of one path's hard decision at an interleaved CRC bit.
module gsk_crc_check #(
    localparam int unsigned CrcLen = gsk_pkg::DciCrcLen,
    localparam int unsigned NumRnti = gsk_pkg::NumRnti,
    localparam int unsigned RntiW = gsk_pkg::RntiW,
    localparam int unsigned AW = gsk_pkg::AW
) (
    input  logic [ CrcLen-1:0]            crc_i,        // p_0 in the most significant bit
    input  logic [NumRnti-1:0]            mask_i,
    input  logic [NumRnti-1:0][RntiW-1:0] rnti_i,
    input  logic [     AW-1:0]            crc_index_i,  // j
    input  logic                          decision_i,
    output logic                          pass_o,
    output logic [NumRnti-1:0]            mask_o
);

  localparam int unsigned PlainBits = CrcLen - RntiW;  // CRC bits not scrambled by the RNTI

  logic [$clog2(CrcLen)-1:0] position;  // 23 - j, also the RNTI bit for j >= 8
  logic                      expected;

  assign position = $clog2(CrcLen)'(CrcLen - 1) - crc_index_i[$clog2(CrcLen)-1:0];
  assign expected = crc_i[position];

  always_comb begin
    mask_o = mask_i;
    pass_o = decision_i == expected;
    if (crc_index_i >= AW'(PlainBits)) begin
      for (int unsigned r = 0; r < NumRnti; r++) begin
        mask_o[r] = mask_i[r] &&
            (decision_i == (expected ^ rnti_i[r][position[$clog2(RntiW)-1:0]]));
      end
      pass_o = |mask_o;
    end
  end

endmodule
