`include "unit_check.svh"

// Front-end unit testbench: the large and the small build side by side.
module tb_front;
  import cct_pkg::*;

  localparam int MaxCycles = 80000;

  logic clk = 1'b0;
  logic done_large;
  logic done_small;
  logic done_spy_large;
  logic done_spy_small;
  int   cycles = 0;

  // The first edge comes after the benches have asserted reset
  initial begin
    #4;
    forever #1 clk = ~clk;
  end

  tb_front_bench #(
      .Cfg (CfgLarge),
      .Seed(11),
      .Name("large")
  ) u_large (
      .clk (clk),
      .done(done_large)
  );

  tb_front_bench #(
      .Cfg (CfgSmall),
      .Seed(23),
      .Name("small")
  ) u_small (
      .clk (clk),
      .done(done_small)
  );

  tb_front_spy #(
      .Cfg (CfgLarge),
      .Seed(31),
      .Name("large")
  ) u_spy_large (
      .clk (clk),
      .done(done_spy_large)
  );

  tb_front_spy #(
      .Cfg (CfgSmall),
      .Seed(37),
      .Name("small")
  ) u_spy_small (
      .clk (clk),
      .done(done_spy_small)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MaxCycles)
      `UNIT_FAIL($sformatf("watchdog: benches still running after %0d cycles", MaxCycles));
  end

  initial begin
    wait (done_large && done_small && done_spy_large && done_spy_small);
    $display("TEST PASSED");
    $finish;
  end

endmodule
