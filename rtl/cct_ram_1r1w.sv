// Simple dual-port RAM wrapper with one write and one registered read port.
module cct_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,     // checks only, the array has no reset
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o
);

  // MACRO SELECTION
  // Only the synthesis flow defines CCT_RAM_MACROS, so simulation and lint always see the
  // behavioural array below.
`ifdef CCT_RAM_MACROS
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacro = Depth * Width > MacroMinBits;

  // ASAP7 fakeregfile sizes and areas in 0.001 um2
  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroDepth[NumMacros] = '{32, 64, 128};
  localparam int unsigned MacroWidth[NumMacros] = '{46, 64, 64};
  localparam int unsigned MacroArea[NumMacros] = '{82413, 229324, 275188};

  // Smallest tiling wins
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
    logic [TileAddrWidth-1:0] wr_tile_addr;
    logic [TileAddrWidth-1:0] rd_tile_addr;
    logic [     RowWidth-1:0] wr_row;
    logic [     RowWidth-1:0] rd_row;
    logic [     RowWidth-1:0] rd_row_q;
    logic [  PaddedWidth-1:0] wr_data_padded;
    logic [  PaddedWidth-1:0] rd_data_rows   [Rows];

    assign wr_tile_addr   = TileAddrWidth'(wr_addr_i);
    assign rd_tile_addr   = TileAddrWidth'(rd_addr_i);
    assign wr_data_padded = PaddedWidth'(wr_data_i);

    if (Rows > 1) begin : g_rows
      assign wr_row = RowWidth'(wr_addr_i >> TileAddrWidth);
      assign rd_row = RowWidth'(rd_addr_i >> TileAddrWidth);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data_o = Width'(rd_data_rows[rd_row_q]);

    // FAN-OUT
    localparam int unsigned Tiles = Rows * Columns;

    logic [Tiles-1:0][TileAddrWidth-1:0] wr_addr_copies;
    logic [Tiles-1:0][TileAddrWidth-1:0] rd_addr_copies;

    cct_ram_fanout #(
        .Width (TileAddrWidth),
        .Copies(Tiles)
    ) u_wr_addr_fanout (
        .in_i (wr_tile_addr),
        .out_o(wr_addr_copies)
    );

    cct_ram_fanout #(
        .Width (TileAddrWidth),
        .Copies(Tiles)
    ) u_rd_addr_fanout (
        .in_i (rd_tile_addr),
        .out_o(rd_addr_copies)
    );

    // TILES
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic                    tile_wr_en;
      logic                    tile_rd_en;
      logic [Columns-1:0][1:0] enable_copies;

      assign tile_wr_en = wr_en_i && wr_row == RowWidth'(row);
      assign tile_rd_en = rd_en_i && rd_row == RowWidth'(row);

      cct_ram_fanout #(
          .Width (2),
          .Copies(Columns)
      ) u_enable_fanout (
          .in_i ({tile_wr_en, tile_rd_en}),
          .out_o(enable_copies)
      );

      for (genvar column = 0; column < Columns; column++) begin : g_column
        localparam int unsigned Tile = row * Columns + column;

        if (Macro == 0) begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (enable_copies[column][0]),
              .raddr_in (rd_addr_copies[Tile]),
              .rdata_out(rd_data_rows[row][column*TileWidth+:TileWidth]),
              .wen_in   (enable_copies[column][1]),
              .waddr_in (wr_addr_copies[Tile]),
              .wdata_in (wr_data_padded[column*TileWidth+:TileWidth]),
              .wmask_in ('1)
          );
        end else if (Macro == 1) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (enable_copies[column][0]),
              .raddr_in (rd_addr_copies[Tile]),
              .rdata_out(rd_data_rows[row][column*TileWidth+:TileWidth]),
              .wen_in   (enable_copies[column][1]),
              .waddr_in (wr_addr_copies[Tile]),
              .wdata_in (wr_data_padded[column*TileWidth+:TileWidth]),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (enable_copies[column][0]),
              .raddr_in (rd_addr_copies[Tile]),
              .rdata_out(rd_data_rows[row][column*TileWidth+:TileWidth]),
              .wen_in   (enable_copies[column][1]),
              .waddr_in (wr_addr_copies[Tile]),
              .wdata_in (wr_data_padded[column*TileWidth+:TileWidth]),
              .wmask_in ('1)
          );
        end
      end
    end
`endif
  end else begin : g_flops
    // STORAGE
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
    end

    // READ
    // A read of the address being written returns the old contents.
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem[rd_addr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> 32'(wr_addr_i) < Depth)
  else $error("write address out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> 32'(rd_addr_i) < Depth)
  else $error("read address out of range");
`endif

endmodule
