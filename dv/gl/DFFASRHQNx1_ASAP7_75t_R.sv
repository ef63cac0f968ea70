// Model of the ASAP7 DFFASRHQNx1 flop with asynchronous set and reset for Verilator.
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  // The platform's model is a sequential UDP, which Verilator updates before other
  // flops sample the same edge. Set wins when both are asserted, as in the Liberty view.
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;
  end

endmodule
