// Simulation model of the ASAP7 fakeram_256x128 single-port macro.
module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] mem[256];

  // An unknown enable, write enable or address spoils the read data, and on a possible
  // write every word, so that a gate-level run from X shows it. Each input is tested on its
  // own, because Icarus 13 reports some concatenations of known bits as unknown.
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0 && ($isunknown(ce_in) || $isunknown(we_in) || $isunknown(addr_in))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int i = 0; i < 256; i++) mem[i] <= 'x;
      end
    end else if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
