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

  // MACRO SELECTION
  // Only the synthesis flow defines CCT_RAM_MACROS, so simulation and lint always see the
  // behavioural array below.
`ifdef CCT_RAM_MACROS
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacro = Depth * Width > MacroMinBits;

  // ASAP7 fakeram7 sizes and areas in 0.001 um2
  localparam int unsigned NumMacros = 9;
  localparam int unsigned MacroDepth[NumMacros] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned MacroWidth[NumMacros] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned MacroArea[NumMacros] = '{
      56435,
      67185,
      75247,
      1517411,
      343985,
      343985,
      365484,
      2751883,
      3353857
  };

  // The tiling with the least macro area wins.
  function automatic int unsigned best_macro();
    longint unsigned best_area = '1;
    int unsigned best = 0;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      longint unsigned area = longint'((Depth + MacroDepth[m] - 1) / MacroDepth[m]) *
          longint'((Width + MacroWidth[m] - 1) / MacroWidth[m]) * longint'(MacroArea[m]);
      if (area < best_area) begin
        best_area = area;
        best = m;
      end
    end
    return best;
  endfunction

  localparam int unsigned Macro = best_macro();
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef CCT_RAM_MACROS
    localparam int unsigned TileDepth = MacroDepth[Macro];
    localparam int unsigned TileWidth = MacroWidth[Macro];
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * TileWidth;

    // ADDRESS SPLIT
    logic [TileAddrWidth-1:0] tile_addr;
    logic [     RowWidth-1:0] row_sel;
    logic [     RowWidth-1:0] rd_row_q;
    logic [  PaddedWidth-1:0] wr_data_padded;
    logic [  PaddedWidth-1:0] rd_data_rows   [Rows];

    assign tile_addr = TileAddrWidth'(addr_i);
    assign wr_data_padded = PaddedWidth'(wr_data_i);

    if (Rows > 1) begin : g_rows
      assign row_sel = RowWidth'(addr_i >> TileAddrWidth);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !wr_i) begin
        rd_row_q <= row_sel;
      end
    end

    // The macro output also changes on a write cycle, where the behavioural model holds it.
    assign rd_data_o = Width'(rd_data_rows[rd_row_q]);

    // TILES
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic tile_en;

      assign tile_en = en_i && row_sel == RowWidth'(row);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [TileWidth-1:0] tile_wr_data;
        logic [TileWidth-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_padded[column*TileWidth+:TileWidth];
        assign rd_data_rows[row][column*TileWidth+:TileWidth] = tile_rd_data;

        case (Macro)
          0: begin : g_64x21
            fakeram7_64x21 u_tile (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (wr_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_tile (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (wr_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_tile (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (wr_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_tile (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (wr_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_tile (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (wr_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_tile (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (wr_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_tile (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (wr_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_tile (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (wr_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_tile (
                .clk    (clk_i),
                .ce_in  (tile_en),
                .we_in  (wr_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wr_data),
                .rd_out (tile_rd_data)
            );
          end
        endcase
      end
    end
`endif
  end else begin : g_flops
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
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> 32'(addr_i) < Depth)
  else $error("address out of range");
`endif

endmodule
