// Pipelined bitonic network that orders unique keys largest first.
module cct_sort_out_bitonic #(
    parameter int unsigned NumItems = 64,
    parameter int unsigned KeyWidth = 32,
    parameter int unsigned LayersPerStage = 1,
    localparam int unsigned Levels = $clog2(NumItems),
    localparam int unsigned NumLayers = Levels * (Levels + 1) / 2,
    localparam int unsigned NumStages = (NumLayers + LayersPerStage - 1) / LayersPerStage
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              valid_i,
    input  logic [NumItems-1:0][KeyWidth-1:0] keys_i,
    output logic                              valid_o,
    output logic [NumItems-1:0][KeyWidth-1:0] keys_o
);

  // LAYER GEOMETRY
  function automatic int unsigned layer_level(int unsigned layer);
    int unsigned first = 0;
    for (int unsigned level = 1; level <= Levels; level++) begin
      if (layer < first + level) begin
        return level;
      end
      first += level;
    end
    return Levels;
  endfunction

  function automatic int unsigned layer_span(int unsigned layer);
    int unsigned first = 0;
    for (int unsigned level = 1; level <= Levels; level++) begin
      if (layer < first + level) begin
        return 1 << (level - 1 - (layer - first));
      end
      first += level;
    end
    return 1;
  endfunction

  // LAYERS
  for (genvar layer = 0; layer < NumLayers; layer++) begin : g_layer
    localparam int unsigned Level = layer_level(layer);
    localparam int unsigned Span = layer_span(layer);
    localparam bit Registered = ((layer + 1) % LayersPerStage == 0) || (layer == NumLayers - 1);

    logic                              in_valid;
    logic [NumItems-1:0][KeyWidth-1:0] in_keys;
    logic [NumItems-1:0][KeyWidth-1:0] result;
    logic                              out_valid;
    logic [NumItems-1:0][KeyWidth-1:0] out_keys;

    if (layer == 0) begin : g_input
      assign in_valid = valid_i;
      assign in_keys  = keys_i;
    end else begin : g_chain
      assign in_valid = g_layer[layer-1].out_valid;
      assign in_keys  = g_layer[layer-1].out_keys;
    end

    // Blocks with bit Level of the index clear end largest first, the others smallest first.
    always_comb begin
      result = in_keys;
      for (int unsigned item = 0; item < NumItems; item++) begin
        if ((item & Span) == 0) begin
          if (((item >> Level) & 1) == 0) begin
            if (in_keys[item] < in_keys[item+Span]) begin
              result[item]      = in_keys[item+Span];
              result[item+Span] = in_keys[item];
            end
          end else begin
            if (in_keys[item] > in_keys[item+Span]) begin
              result[item]      = in_keys[item+Span];
              result[item+Span] = in_keys[item];
            end
          end
        end
      end
    end

    if (Registered) begin : g_stage
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          out_valid <= 1'b0;
        end else begin
          out_valid <= in_valid;
        end
      end

      always_ff @(posedge clk_i) begin
        out_keys <= result;
      end
    end else begin : g_pass
      assign out_valid = in_valid;
      assign out_keys  = result;
    end
  end

  assign valid_o = g_layer[NumLayers-1].out_valid;
  assign keys_o  = g_layer[NumLayers-1].out_keys;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (NumItems == (1 << Levels) && LayersPerStage >= 1)
    else $fatal(1, "bitonic network needs a power-of-two size");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##NumStages valid_o)
  else $error("network latency differs from its stage count");

  // Keys must be distinct, so the order is the same for every network.
  for (genvar item = 0; item + 1 < NumItems; item++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> keys_o[item] > keys_o[item+1])
    else $error("network output out of order at %0d", item);
  end
`endif

endmodule
