// Reset synchronizer: asynchronous assertion, synchronous release.
module cct_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // SYNCHRONIZER
  // Stands in for a library synchronizer cell, which the flow may swap in by name.
  logic [Stages-1:0] chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = chain_q[Stages-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (Stages >= 2)
    else $fatal(1, "synchronizer needs two stages");
`endif

endmodule
