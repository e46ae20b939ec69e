// ============================================================================
// asap7_flops.sv : ASAP7 flop models for netlists among RTL
// ============================================================================

// The platform models build these flops from UDP tables. Verilator can update
// such a flop before the RTL flops on the same edge have sampled its output,
// which a unit netlist beside RTL turns into a one-cycle error. These models
// update on the edge like RTL flops, and hold any value until reset.

// Flop with active-low asynchronous reset and set, inverted output. Set wins
// when both are asserted, as in the platform's table.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule

// Flop without reset
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
