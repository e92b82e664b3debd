`include "unit_check.svh"

module tb_sweep;
  import cct_pkg::*;

  localparam int NumHarnesses = 14;
  localparam int CycleLimit = 20000;

  logic clk;
  logic rst_n;
  int cycle;
  logic [NumHarnesses-1:0] done;

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    // Drive a real falling edge so the asynchronous resets act before the first clock.
    cycle = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("done %b at cycle %0d", done, cycle);
      `UNIT_FAIL("watchdog expired");
    end
  end

  // SEED AND FOUR PASSES
  tb_sweep_chain #(
      .Cfg(CfgLarge)
  ) u_chain_large (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done (done[0])
  );

  tb_sweep_chain #(
      .Cfg(CfgSmall)
  ) u_chain_small (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done (done[1])
  );

  // SINGLE PASSES
  for (genvar build = 0; build < 2; build++) begin : g_build
    localparam cct_cfg_t Cfg = build == 0 ? CfgLarge : CfgSmall;

    tb_sweep_pass #(
        .Cfg      (Cfg),
        .Forward  (1'b1),
        .BreakRow (0),
        .NextBreak(30),
        .UseSeam  (1'b0),
        .Buffered (1'b1)
    ) u_forward_first (
        .clk  (clk),
        .rst_n(rst_n),
        .cycle(cycle),
        .done (done[2+6*build])
    );

    tb_sweep_pass #(
        .Cfg      (Cfg),
        .Forward  (1'b0),
        .BreakRow (30),
        .NextBreak(66),
        .UseSeam  (1'b1),
        .Buffered (1'b1)
    ) u_reverse (
        .clk  (clk),
        .rst_n(rst_n),
        .cycle(cycle),
        .done (done[3+6*build])
    );

    tb_sweep_pass #(
        .Cfg      (Cfg),
        .Forward  (1'b1),
        .BreakRow (66),
        .NextBreak(30),
        .UseSeam  (1'b1),
        .Buffered (1'b1)
    ) u_forward (
        .clk  (clk),
        .rst_n(rst_n),
        .cycle(cycle),
        .done (done[4+6*build])
    );

    tb_sweep_pass #(
        .Cfg      (Cfg),
        .Forward  (1'b0),
        .BreakRow (30),
        .NextBreak(0),
        .UseSeam  (1'b1),
        .Buffered (1'b0)
    ) u_reverse_stream (
        .clk  (clk),
        .rst_n(rst_n),
        .cycle(cycle),
        .done (done[5+6*build])
    );

    tb_sweep_pass #(
        .Cfg      (Cfg),
        .Forward  (1'b1),
        .BreakRow (0),
        .NextBreak(35),
        .UseSeam  (1'b1),
        .Buffered (1'b1)
    ) u_forward_classic (
        .clk  (clk),
        .rst_n(rst_n),
        .cycle(cycle),
        .done (done[6+6*build])
    );

    tb_sweep_pass #(
        .Cfg      (Cfg),
        .Forward  (1'b0),
        .BreakRow (35),
        .NextBreak(0),
        .UseSeam  (1'b1),
        .Buffered (1'b1)
    ) u_reverse_classic (
        .clk  (clk),
        .rst_n(rst_n),
        .cycle(cycle),
        .done (done[7+6*build])
    );
  end

  // COMPLETION
  initial begin
    wait (&done);
    @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
