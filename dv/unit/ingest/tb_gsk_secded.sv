// SECDED testbench wrapper: encode, flip the chosen bits, decode.
module tb_gsk_secded (
    input  logic [ 95:0] data_i,
    input  logic [103:0] flip_i,
    output logic [  7:0] check_o,
    output logic [ 95:0] data_o,
    output logic         corrected_o,
    output logic         uncorrectable_o
);

  logic [103:0] stored;

  gsk_secded_enc #(
      .DataW(96)
  ) u_enc (
      .data_i (data_i),
      .check_o(check_o)
  );

  assign stored = {check_o, data_i} ^ flip_i;

  gsk_secded_dec #(
      .DataW(96)
  ) u_dec (
      .data_i         (stored[95:0]),
      .check_i        (stored[103:96]),
      .data_o         (data_o),
      .corrected_o    (corrected_o),
      .uncorrectable_o(uncorrectable_o)
  );

endmodule
