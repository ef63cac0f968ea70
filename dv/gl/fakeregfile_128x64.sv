// Simulation model of the ASAP7 fakeregfile_128x64 macro with one read and one write port.
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        rclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 6:0] waddr_in,
    input  logic [ 6:0] raddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

  // WRITE PORT
  // An unknown enable or address on a possible write spoils every word. Each input is tested
  // on its own, because Icarus 13 reports some concatenations of known bits as unknown.
  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0 && ($isunknown(wen_in) || $isunknown(waddr_in))) begin
      for (int i = 0; i < 128; i++) mem[i] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // A read of the address written in the same cycle returns the old word.
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b0 && ($isunknown(ren_in) || $isunknown(raddr_in))) rdata_out <= 'x;
    else if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
