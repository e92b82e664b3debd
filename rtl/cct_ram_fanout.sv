// Buffer tree for the pins that every tile of a macro array shares.
module cct_ram_fanout #(
    parameter int unsigned Width  = 1,
    parameter int unsigned Copies = 1
) (
    input  logic [ Width-1:0]            in_i,
    output logic [Copies-1:0][Width-1:0] out_o
);

  localparam int unsigned LeafLoads = 8;
  localparam int unsigned Leaves = (Copies + LeafLoads - 1) / LeafLoads;

`ifdef CCT_RAM_MACROS
  // TREE
  // The mapper takes the tile pins for a single small load and drives them from a minimum-size
  // gate, which costs about 2 ns on a 65-tile array. Past eight tiles each bit gets a root buffer
  // and one leaf buffer per eight tiles, so the logic ahead of the wrapper sees one buffer input.
  if (Leaves > 1) begin : g_tree
    for (genvar index = 0; index < Width; index++) begin : g_bit
      logic              root;
      logic [Leaves-1:0] leaf;

      BUFx4f_ASAP7_75t_R u_root (
          .A(in_i[index]),
          .Y(root)
      );

      for (genvar group = 0; group < Leaves; group++) begin : g_leaf
        BUFx4f_ASAP7_75t_R u_leaf (
            .A(root),
            .Y(leaf[group])
        );
      end

      for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
        assign out_o[copy][index] = leaf[copy/LeafLoads];
      end
    end
  end else begin : g_direct
    assign out_o = {Copies{in_i}};
  end
`else
  assign out_o = {Copies{in_i}};
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (Width >= 1 && Copies >= 1)
    else $fatal(1, "fan-out needs at least one bit and one copy");
`endif

endmodule
