// CRC6, CRC11 or CRC24C of a payload, 16 bits a cycle.
module gsk_enc_crc #(
    localparam int unsigned ChunkW = 16,
    localparam int unsigned RegW   = gsk_pkg::DciCrcLen
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic [       1:0] length_sel_i,    // 0 CRC6, 1 CRC11, 2 CRC24C
    input  logic              leading_ones_i,
    input  logic              chunk_valid_i,
    input  logic [ChunkW-1:0] chunk_i,         // first bit in bit 0
    input  logic [ChunkW-1:0] chunk_select_i,  // one-hot, bit i takes bits 0 to i
    output logic [  RegW-1:0] crc_o            // p_0 in bit 23, left aligned
);

  // Generator polynomials without the top term, left aligned in 24 bits.
  localparam logic [RegW-1:0] PolyCrc6 = 24'b100001 << 18;
  localparam logic [RegW-1:0] PolyCrc11 = 24'b11000100001 << 13;
  localparam logic [RegW-1:0] PolyCrc24c = 24'b101100101011000100010111;

  function automatic logic [RegW-1:0] shift_in(logic [RegW-1:0] state, logic bit_value,
                                               logic [RegW-1:0] poly);
    logic feedback;
    feedback = state[RegW-1] ^ bit_value;
    return (state << 1) ^ (feedback ? poly : '0);
  endfunction

  // State after 24 ones, the DCI prefix of TS 38.212 section 7.3.2.
  function automatic logic [RegW-1:0] ones_state();
    logic [RegW-1:0] state;
    state = '0;
    for (int unsigned i = 0; i < RegW; i++) state = shift_in(state, 1'b1, PolyCrc24c);
    return state;
  endfunction

  localparam logic [RegW-1:0] OnesState = ones_state();

  // State after the selected number of chunk bits
  function automatic logic [RegW-1:0] advance(logic [RegW-1:0] start, logic [ChunkW-1:0] chunk,
                                              logic [ChunkW-1:0] select, logic [RegW-1:0] poly);
    logic [RegW-1:0] state;
    logic [RegW-1:0] result;
    state  = start;
    result = '0;
    for (int unsigned i = 0; i < ChunkW; i++) begin
      state  = shift_in(state, chunk[i], poly);
      result = result | (select[i] ? state : '0);
    end
    return result;
  endfunction

  logic [RegW-1:0] state_q;
  logic [RegW-1:0] state_crc6;
  logic [RegW-1:0] state_crc11;
  logic [RegW-1:0] state_crc24c;
  logic [RegW-1:0] state_next;

  // One update per generator, so each is a fixed XOR network and only the results are
  // selected. A shared update with the generator as a signal chains its feedback through all
  // 16 bits and misses the clock.
  assign state_crc6   = advance(state_q, chunk_i, chunk_select_i, PolyCrc6);
  assign state_crc11  = advance(state_q, chunk_i, chunk_select_i, PolyCrc11);
  assign state_crc24c = advance(state_q, chunk_i, chunk_select_i, PolyCrc24c);

  always_comb begin
    unique case (length_sel_i)
      2'd0: state_next = state_crc6;
      2'd1: state_next = state_crc11;
      default: state_next = state_crc24c;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (start_i) begin
      state_q <= leading_ones_i ? OnesState : '0;
    end else if (chunk_valid_i) begin
      state_q <= state_next;
    end
  end

  assign crc_o = state_q;

`ifndef SYNTHESIS
  chunk_select_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chunk_valid_i |-> $onehot(
      chunk_select_i
  ));
`endif

endmodule
