`include "unit_check.svh"

// Unit testbench of the energy sums, large and small builds side by side.
module tb_sums;
  import cct_pkg::*;

  localparam int unsigned Watchdog = 60000;

  logic        clk;
  logic [31:0] cycle;
  logic        large_done;
  logic        small_done;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    cycle = '0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  tb_sums_run #(
      .Cfg  (CfgLarge),
      .Build("large")
  ) u_large (
      .clk  (clk),
      .cycle(cycle),
      .done (large_done)
  );

  tb_sums_run #(
      .Cfg  (CfgSmall),
      .Build("small")
  ) u_small (
      .clk  (clk),
      .cycle(cycle),
      .done (small_done)
  );

  always @(posedge clk) begin
    if (large_done && small_done) begin
      $display("TEST PASSED");
      $finish;
    end
    if (cycle > Watchdog) begin
      `UNIT_FAIL($sformatf("watchdog: no result after %0d cycles", Watchdog));
    end
  end

endmodule
