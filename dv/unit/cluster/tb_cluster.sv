`include "unit_check.svh"

module tb_cluster;

  localparam int unsigned ResetCycles = 10;
  localparam int unsigned Watchdog = 20000;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  string       outdir;
  logic        large_done;
  logic        small_done;

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "missing +outdir");
    end
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
  end

  // BENCHES
  cluster_bench #(
      .SmallBuild(1'b0),
      .Name      ("large")
  ) u_large (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .outdir(outdir),
      .done  (large_done)
  );

  cluster_bench #(
      .SmallBuild(1'b1),
      .Name      ("small")
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .outdir(outdir),
      .done  (small_done)
  );

  // END
  // Both benches start with random state, so their done outputs are read only after reset.
  initial begin
    wait (cycle > ResetCycles);
    wait (large_done === 1'b1 && small_done === 1'b1);
    if (u_large.num_events == 0 || u_large.checked != u_large.num_events ||
        u_small.num_events == 0 || u_small.checked != u_small.num_events) begin
      `UNIT_FAIL($sformatf(
                 "events checked: large %0d of %0d, small %0d of %0d",
                 u_large.checked,
                 u_large.num_events,
                 u_small.checked,
                 u_small.num_events
                 ));
    end
    if (u_large.float_checked == 0 || u_small.float_checked == 0) begin
      `UNIT_FAIL("no centroid compared with exact shares");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (cycle == Watchdog);
    `UNIT_FAIL($sformatf("watchdog at cycle %0d", cycle));
  end

endmodule
