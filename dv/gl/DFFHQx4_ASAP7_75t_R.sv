// Model of the ASAP7 DFFHQx4 flop for Verilator.
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  // The platform's model is a sequential UDP, which Verilator updates before other
  // flops sample the same edge, so every gate-level pipeline raced.
  always_ff @(posedge CLK) Q <= D;

endmodule
