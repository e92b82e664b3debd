// Flop models of the platform's sequential cells for the Verilator gate-level runs.
`timescale 1ns / 1ps

// The platform's models build each flop from a sequential UDP behind $setuphold delayed nets.
// In Verilator 5.052 a flop of such a model can take the new output of another flop clocked by the
// same edge, so that a pipeline loses stages. These models use plain edge-triggered blocks,
// with the same function: set wins over reset, and nothing is initialized. The netlists tie
// one of the two asynchronous pins high, so the order of their release is not modelled.

// ASYNCHRONOUS SET AND RESET
module DFFASRHQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire RESETN,
    input  wire SETN,
    input  wire CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule

// RISING EDGE
module DFFHQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);
  always @(posedge CLK) Q <= D;
endmodule

// FALLING EDGE
module DFFLQNx1_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg  QN,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);
  always @(negedge CLK) Q <= D;
endmodule
