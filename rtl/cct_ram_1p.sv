// Single-port RAM wrapper with a registered read.
module cct_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,     // checks only, the array has no reset
    input  logic                 en_i,
    input  logic                 wr_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wr_data_i,
    output logic [    Width-1:0] rd_data_o
);

  // STORAGE
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (wr_i) begin
        mem[addr_i] <= wr_data_i;
      end else begin
        rd_data_o <= mem[addr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> 32'(addr_i) < Depth)
  else $error("address out of range");
`endif

endmodule
