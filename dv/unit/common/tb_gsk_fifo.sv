// FIFO testbench wrapper with a 16-bit payload.
module tb_gsk_fifo #(
    parameter int unsigned Depth = 3
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [               15:0] in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [               15:0] out_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  gsk_fifo #(
      .data_t(logic [15:0]),
      .Depth (Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count_o)
  );

endmodule
