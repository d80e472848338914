// ASAP7 flop models for Verilator

// The platform's sequential primitives update at once in a Verilator build,
// so a flop on a gated clock can capture a value launched at the same edge.
// These models update with non-blocking assignments, as the flow's own dff.v
// does, and replace the platform's flops in the Verilator gate-level build only.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule

// Set wins when both are asserted, as in the platform model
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
