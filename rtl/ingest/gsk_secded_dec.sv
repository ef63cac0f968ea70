// Extended Hamming (SECDED) checker with single-bit correction.
module gsk_secded_dec #(
    parameter int unsigned DataW = 96,
    localparam int unsigned HammingW = $clog2(DataW + $clog2(DataW) + 1),
    localparam int unsigned CheckW = HammingW + 1
) (
    input  logic [ DataW-1:0] data_i,
    input  logic [CheckW-1:0] check_i,
    output logic [ DataW-1:0] data_o,
    output logic              corrected_o,
    output logic              uncorrectable_o
);

  // Same bit placement as the generator.
  function automatic logic [DataW-1:0][HammingW-1:0] data_positions();
    int unsigned position;
    position = 3;
    for (int unsigned j = 0; j < DataW; j++) begin
      if ((position & (position - 1)) == 0) position++;
      data_positions[j] = HammingW'(position);
      position++;
    end
  endfunction

  localparam logic [DataW-1:0][HammingW-1:0] Position = data_positions();

  // SYNDROME
  logic [HammingW-1:0] expected;
  // The overall parity is recomputed below over the stored word.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                expected_parity_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HammingW-1:0] syndrome;
  logic                parity_error;
  logic                syndrome_is_check;
  logic [   DataW-1:0] flip;

  gsk_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i (data_i),
      .check_o({expected_parity_unused, expected})
  );

  assign syndrome = expected ^ check_i[HammingW-1:0];
  assign parity_error = ^{data_i, check_i};
  assign syndrome_is_check = (syndrome & (syndrome - 1'b1)) == '0;

  // CORRECTION
  for (genvar j = 0; j < DataW; j++) begin : gen_flip
    assign flip[j] = parity_error && (syndrome == Position[j]);
  end

  // An odd parity with a syndrome that names no bit means three or more errors.
  assign data_o = data_i ^ flip;
  assign corrected_o = parity_error && (syndrome_is_check || (flip != '0));
  assign uncorrectable_o = (!parity_error && (syndrome != '0)) ||
      (parity_error && !syndrome_is_check && (flip == '0));

endmodule
