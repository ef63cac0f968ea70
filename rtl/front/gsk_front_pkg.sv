// Pre-frozen positions of rate matching, shared by the planner and the encoder.
package gsk_front_pkg;

  localparam int unsigned PosW = gsk_tables_pkg::ReliabilityW + 1;
  localparam int unsigned BlockLog2Min = 5;  // 32 sub-blocks
  localparam gsk_tables_pkg::gsk_subblock_t SubblockInverse = gsk_tables_pkg::subblock_inverse();

  // Pre-frozen test of a u position through the inverse of J(n) of TS 38.212 section 5.4.1.1
  function automatic logic prefrozen(
      input logic [gsk_tables_pkg::ReliabilityW-1:0] position,
      input logic [gsk_pkg::NLog2W-1:0] n_log2, input gsk_pkg::gsk_rm_mode_e mode,
      input logic [PosW-1:0] bound, input logic [PosW-1:0] punctured, input logic [PosW-1:0] kept);
    logic [gsk_pkg::NLog2W-1:0] block_log2;
    logic [gsk_tables_pkg::SubblockW-1:0] block;
    logic [gsk_tables_pkg::ReliabilityW-1:0] offset_mask;
    logic [PosW-1:0] rate_index;
    block_log2 = n_log2 - gsk_pkg::NLog2W'(BlockLog2Min);
    block = gsk_tables_pkg::SubblockW'(position >> block_log2);
    offset_mask = ~(gsk_tables_pkg::ReliabilityW'('1) << block_log2);
    rate_index = (PosW'(SubblockInverse[block]) << block_log2) | PosW'(position & offset_mask);
    unique case (mode)
      gsk_pkg::RmPuncture: return rate_index < punctured || PosW'(position) < bound;
      gsk_pkg::RmShorten: return rate_index >= kept;
      default: return 1'b0;
    endcase
  endfunction

endpackage
