// Flop cells of the ASAP7 platform for gate-level runs in Verilator
//
// The platform's flop primitives become writes made while the clock is high
// in Verilator, run one after another, so a flop can take the value its
// neighbour was given on the same edge. These models sample on the edge, and
// the gate-level build uses them in place of the platform's sequential file.
`timescale 1ns / 10ps

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) Q <= D;
endmodule

module DFFHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

// Set wins when both are asserted, as in the platform's table
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule
