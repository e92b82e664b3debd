// Shift chains of the flop cells, run on the platform's models in Icarus and on ours in Verilator.
`timescale 1ns / 1ps
module gate_flops_tb;

  reg     clk = 1'b0;
  reg     rst_n = 1'b1;
  reg     set_n = 1'b1;
  reg     d = 1'b0;
  integer errors = 0;

  always #1.25 clk = ~clk;

  // RISING-EDGE CHAIN
  // Each stage must take the value its predecessor held before the edge.
  wire q1, q2, q3, qn4, qn5;
  DFFHQx4_ASAP7_75t_R u_q1 (
      .Q  (q1),
      .D  (d),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_q2 (
      .Q  (q2),
      .D  (q1),
      .CLK(clk)
  );
  DFFHQNx1_ASAP7_75t_R u_q3 (
      .QN (q3),
      .D  (~q2),
      .CLK(clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_q4 (
      .QN    (qn4),
      .D     (q3),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R u_q5 (
      .QN    (qn5),
      .D     (~qn4),
      .RESETN(1'b1),
      .SETN  (set_n),
      .CLK   (clk)
  );

  // FALLING-EDGE STAGE
  wire qn6;
  DFFLQNx1_ASAP7_75t_R u_q6 (
      .QN (qn6),
      .D  (q1),
      .CLK(clk)
  );

  task expect_chain;
    input [4:0] chain;
    begin
      if ({q1, q2, q3, ~qn4, ~qn5} !== chain) begin
        $display("at %0t: chain %b, expected %b", $time, {q1, q2, q3, ~qn4, ~qn5}, chain);
        errors = errors + 1;
      end
    end
  endtask

  // SEQUENCE
  // Inputs change and outputs are sampled 1 ns after a rising edge, clear of both edges.
  initial begin
    #0.5 rst_n = 1'b0;
    set_n = 1'b0;
    #0.1;
    if (qn4 !== 1'b1 || qn5 !== 1'b0) begin
      $display("asynchronous reset and set: qn4 %b qn5 %b, expected 1 and 0", qn4, qn5);
      errors = errors + 1;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    set_n = 1'b1;
    repeat (6) @(posedge clk);
    #1 d = 1'b1;
    @(posedge clk) #1 expect_chain(5'b10000);
    d = 1'b0;
    @(posedge clk) #1 expect_chain(5'b01000);
    if (qn6 !== 1'b0) begin
      $display("falling-edge stage: qn6 %b, expected 0", qn6);
      errors = errors + 1;
    end
    @(posedge clk) #1 expect_chain(5'b00100);
    if (qn6 !== 1'b1) begin
      $display("falling-edge stage: qn6 %b, expected 1", qn6);
      errors = errors + 1;
    end
    @(posedge clk) #1 expect_chain(5'b00010);
    @(posedge clk) #1 expect_chain(5'b00001);
    @(posedge clk) #1 expect_chain(5'b00000);

    if (errors == 0) $display("GATE FLOPS PASSED");
    else $display("GATE FLOPS FAILED: %0d errors", errors);
    $finish;
  end

endmodule
