// Flop of the ASAP7 netlists for Verilator, which takes no UDP tables.
`timescale 1ps / 1ps

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule
