// Register array in flops with one parity bit per word and combinational reads.
module gsk_regarray #(
    parameter  int unsigned Words    = 1,
    parameter  int unsigned Width    = 8,
    parameter  int unsigned NumReads = 1,
    localparam int unsigned AddrW    = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,         // disables the assertions only
    input  logic                           we_i,
    input  logic [   AddrW-1:0]            waddr_i,
    input  logic [   Width-1:0]            wdata_i,
    input  logic                           parity_flip_i,  // store a wrong parity bit
    input  logic [NumReads-1:0][AddrW-1:0] raddr_i,
    output logic [NumReads-1:0][Width-1:0] rdata_o,
    output logic [NumReads-1:0]            rerror_o
);

  // STORAGE
  logic [Width-1:0] data_q  [Words];
  logic             parity_q[Words];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      data_q[waddr_i]   <= wdata_i;
      parity_q[waddr_i] <= (^wdata_i) ^ parity_flip_i;
    end
  end

  // WORD CHECK
  // Every word is checked straight from its flops, so a read only selects the result and the
  // parity tree stays off the address path.
  logic [Words-1:0] word_error;

  for (genvar w = 0; w < Words; w++) begin : g_check
    assign word_error[w] = (^data_q[w]) ^ parity_q[w];
  end

  // READ
  for (genvar r = 0; r < NumReads; r++) begin : g_read
    logic [AddrW-1:0] address;
    assign address     = (Words > 1) ? raddr_i[r] : '0;
    assign rdata_o[r]  = data_q[address];
    assign rerror_o[r] = word_error[address];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  write_address_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Words);
`endif

endmodule
