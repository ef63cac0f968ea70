// Extended Hamming (SECDED) check-bit generator.
module gsk_secded_enc #(
    parameter int unsigned DataW = 96,
    localparam int unsigned HammingW = $clog2(DataW + $clog2(DataW) + 1),
    localparam int unsigned CheckW = HammingW + 1
) (
    input  logic [ DataW-1:0] data_i,
    output logic [CheckW-1:0] check_o
);

  // Data bit j sits at the j-th Hamming position that is not a power of two.
  function automatic logic [HammingW-1:0][DataW-1:0] cover_masks();
    int unsigned position;
    cover_masks = '0;
    position = 3;
    for (int unsigned j = 0; j < DataW; j++) begin
      if ((position & (position - 1)) == 0) position++;
      for (int unsigned i = 0; i < HammingW; i++) begin
        cover_masks[i][j] = ((position >> i) & 1) != 0;
      end
      position++;
    end
  endfunction

  localparam logic [HammingW-1:0][DataW-1:0] CoverMask = cover_masks();

  logic [HammingW-1:0] hamming;

  for (genvar i = 0; i < HammingW; i++) begin : gen_check
    assign hamming[i] = ^(data_i & CoverMask[i]);
  end

  assign check_o = {^{data_i, hamming}, hamming};

endmodule
