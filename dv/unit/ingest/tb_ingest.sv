`include "unit_check.svh"

module tb_ingest;
  import cct_pkg::*;

  localparam int unsigned WatchdogCycles = 100_000;

  logic clk;
  logic large_done;
  logic small_done;
  int   large_errors;
  int   small_errors;
  int   large_cycles;
  int   small_cycles;
  logic lane_done;
  int   lane_errors;
  int   lane_cycles;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  // BENCHES
  tb_ingest_bench #(
      .Cfg   (CfgLarge),
      .Prefix("large")
  ) u_large (
      .clk   (clk),
      .done  (large_done),
      .errors(large_errors),
      .cycles(large_cycles)
  );

  tb_ingest_bench #(
      .Cfg   (CfgSmall),
      .Prefix("small")
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .errors(small_errors),
      .cycles(small_cycles)
  );

  tb_ingest_lane #(
      .Cfg(CfgSmall)
  ) u_lane (
      .clk   (clk),
      .done  (lane_done),
      .errors(lane_errors),
      .cycles(lane_cycles)
  );

  // WATCHDOG
  initial begin
    for (int cycle = 0; cycle < WatchdogCycles; cycle++) begin
      @(posedge clk);
      if (large_done && small_done && lane_done) begin
        break;
      end
    end
    if (!(large_done && small_done && lane_done)) begin
      `UNIT_FAIL($sformatf("watchdog: benches still running after %0d cycles", WatchdogCycles));
    end
    if (large_cycles == 0 || small_cycles == 0 || lane_cycles == 0) begin
      `UNIT_FAIL("no vectors were checked");
    end
    if (large_errors != 0 || small_errors != 0) begin
      `UNIT_FAIL(
          $sformatf(
          "%0d mismatches in the large build, %0d in the small build", large_errors, small_errors));
    end
    if (lane_errors != 0) begin
      `UNIT_FAIL($sformatf("%0d mismatches in the lane check after reset", lane_errors));
    end
    $display("checked %0d large and %0d small cycles", large_cycles, small_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
