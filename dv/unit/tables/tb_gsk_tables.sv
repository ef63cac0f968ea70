// Read port onto the constant tables for the table check.
module tb_gsk_tables (
    input  logic                                    clk_i,
    input  logic [                             9:0] index_i,
    output logic [gsk_tables_pkg::ReliabilityW-1:0] reliability_o,
    output logic [gsk_tables_pkg::ReliabilityW-1:0] rank_o,
    output logic [gsk_tables_pkg::InterleaverW-1:0] interleaver_o,
    output logic [   gsk_tables_pkg::SubblockW-1:0] subblock_o,
    output logic [   gsk_tables_pkg::SubblockW-1:0] subblock_inverse_o
);

  import gsk_tables_pkg::*;

  localparam gsk_reliability_t Rank = reliability_rank();
  localparam gsk_subblock_t SubblockInverse = subblock_inverse();

  always_ff @(posedge clk_i) begin
    reliability_o <= Reliability[index_i];
    rank_o <= Rank[index_i];
    interleaver_o <= (32'(index_i) < NumInterleaver) ? InputInterleaver[index_i[7:0]] : '0;
    subblock_o <= SubblockPattern[index_i[4:0]];
    subblock_inverse_o <= SubblockInverse[index_i[4:0]];
  end

endmodule
