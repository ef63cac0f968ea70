// Index of the lowest set bit, as a balanced tree.
module gsk_lowest_one #(
    parameter int unsigned Width  = 16,
    parameter int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] bits_i,
    output logic              found_o,
    output logic [IndexW-1:0] index_o
);

  localparam int unsigned Levels = $clog2(Width);
  localparam int unsigned Leaves = 1 << Levels;

  logic [Leaves-1:0] found;
  logic [Leaves-1:0][IndexW-1:0] index;

  always_comb begin
    found = '0;
    index = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      found[i] = bits_i[i];
      index[i] = IndexW'(i);
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned i = 0; i < (Leaves >> (level + 1)); i++) begin
        index[i] = found[2*i] ? index[2*i] : index[2*i+1];
        found[i] = found[2*i] | found[2*i+1];
      end
    end
  end

  assign found_o = found[0];
  assign index_o = index[0];

endmodule
