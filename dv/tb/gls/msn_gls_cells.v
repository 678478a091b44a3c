// Flop of the ASAP7 library written from its Liberty function for the Verilator netlist runs.
`timescale 1ns / 10ps
`celldefine
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  // ff (IQ, IQN) with next_state D, clocked_on CLK, and Q = IQ
  always @(posedge CLK) Q <= D;

endmodule
`endcelldefine
