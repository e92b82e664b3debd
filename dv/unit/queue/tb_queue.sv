`include "unit_check.svh"

// Unit testbench of the queue, large and small builds side by side.
module tb_queue;
  import cct_pkg::*;

  localparam int unsigned Watchdog = 20000;

  logic        clk;
  // The queue's checks sample the reset as a disable condition beside its asynchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [31:0] cycle;
  logic        large_done;
  logic        small_done;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  tb_queue_run #(
      .Cfg  (CfgLarge),
      .Build("large")
  ) u_large (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done (large_done)
  );

  tb_queue_run #(
      .Cfg  (CfgSmall),
      .Build("small")
  ) u_small (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done (small_done)
  );

  always_ff @(posedge clk) begin
    if (large_done && small_done) begin
      $display("TEST PASSED");
      $finish;
    end
    if (rst_n && cycle > Watchdog) begin
      `UNIT_FAIL($sformatf("watchdog: no result after %0d cycles", Watchdog));
    end
  end

endmodule
