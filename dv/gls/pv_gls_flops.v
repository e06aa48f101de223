// In a Verilator run the UDP tables of the library flops let a flop see the new state of the flop
// ahead of it on the same edge. These models of the flops that synthesis maps to take their place
// there, next to the flow's dff.v.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  // SETN wins when both are low, as in the library's clear_preset_var
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;

endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
