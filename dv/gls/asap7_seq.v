// Behavioral models of the ASAP7 flops that the netlists use, for Verilator.
//
// The platform models are UDP tables. Verilator 5.052 turns them into blocking
// updates and removes the buffers between two flops, so a flop fed by another
// flop through buffers alone can take that flop's new value in the same edge.
// These models update with nonblocking assignments. Icarus keeps the platform
// models.

module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output reg QN;
  input D, RESETN, SETN, CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) Q <= D;
endmodule
