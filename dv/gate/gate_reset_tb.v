// Reset from an unknown state, checking that the control outputs of a netlist become known.
`timescale 1ns / 1ps
module gate_reset_tb;

  parameter integer ResetCycles = 8;
  parameter integer CheckCycles = 200;
  parameter integer ApplyReset = 1;  // 0 leaves rst_n high, to show that the check sees X

  // CLOCK AND RESET
  // rst_n starts high and falls before the first edge, so the asynchronous reset is applied
  // while every flop still holds X.
  reg     clk = 1'b0;
  reg     rst_n = 1'b1;
  integer cycle = 0;  // edges since the release
  integer errors = 0;

  always #1.25 clk = ~clk;

  // DUT, IDLE INPUTS AND CHECKS
  // The included file is written by reset_check.py from the port list of the netlist. It holds
  // the DUT, a register at its idle value for each input, NumControls and check_controls.
  `include "gate_ports.vh"

  // SEQUENCE
  initial begin
    #0.5 rst_n = (ApplyReset == 0);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    repeat (CheckCycles) begin
      @(posedge clk) cycle = cycle + 1;
      @(negedge clk) check_controls();
    end

    if (errors == 0) begin
      $display("GATE RESET PASSED: %0d control outputs known in each of %0d cycles after reset",
               NumControls, CheckCycles);
    end else begin
      $display("GATE RESET FAILED: %0d X or Z samples on the control outputs", errors);
    end
    $finish;
  end

endmodule
