// -----------------------------------------------------------------------------
// kvr_ram_tiled.sv : memory array tiled from ASAP7 macros
// -----------------------------------------------------------------------------

module kvr_ram_tiled #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter bit TwoPort = 1'b1,
    parameter int unsigned Macro = kvr_ram_pkg::select_macro(Depth, Width, TwoPort),
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  // ===========================================================================
  // Tile grid
  // ===========================================================================

  localparam int unsigned TileDepth = kvr_ram_pkg::MacroDepth[Macro];
  localparam int unsigned TileWidth = kvr_ram_pkg::MacroWidth[Macro];
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned Rows = kvr_ram_pkg::ceil_div(Depth, TileDepth);
  localparam int unsigned Columns = kvr_ram_pkg::ceil_div(Width, TileWidth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Columns * TileWidth;
  localparam int unsigned FullAddrWidth = TileAddrWidth + RowWidth;

  logic [FullAddrWidth-1:0] raddr_full;
  logic [FullAddrWidth-1:0] waddr_full;
  logic [TileAddrWidth-1:0] raddr_tile;
  logic [TileAddrWidth-1:0] waddr_tile;
  logic [     RowWidth-1:0] raddr_row;
  logic [     RowWidth-1:0] waddr_row;
  logic [         Rows-1:0] read_hit_q;
  logic [     PadWidth-1:0] wdata_pad;
  logic [     PadWidth-1:0] rdata_row  [Rows];

  // ===========================================================================
  // Address split
  // ===========================================================================

  assign raddr_full = FullAddrWidth'(raddr_i);
  assign waddr_full = FullAddrWidth'(waddr_i);
  assign raddr_tile = raddr_full[TileAddrWidth-1:0];
  assign waddr_tile = waddr_full[TileAddrWidth-1:0];
  assign raddr_row  = (Rows > 1) ? raddr_full[FullAddrWidth-1:TileAddrWidth] : '0;
  assign waddr_row  = (Rows > 1) ? waddr_full[FullAddrWidth-1:TileAddrWidth] : '0;

  // Bits past Width repeat the data rather than zeros, since every constant
  // macro pin gets its own tie cell in the flow. The read path drops them.
  always_comb begin
    for (int index = 0; index < PadWidth; index++) begin
      wdata_pad[index] = wdata_i[index%Width];
    end
  end

  // ===========================================================================
  // Tiles
  // ===========================================================================

  for (genvar row = 0; row < Rows; row++) begin : g_row
    logic read_row;
    logic write_row;

    assign read_row  = re_i && (raddr_row == RowWidth'(row));
    assign write_row = we_i && (waddr_row == RowWidth'(row));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      kvr_ram_macro #(
          .Macro(Macro)
      ) u_tile (
          .clk_i  (clk_i),
          .re_i   (read_row),
          .raddr_i(raddr_tile),
          .rdata_o(rdata_row[row][column*TileWidth+:TileWidth]),
          .we_i   (write_row),
          .waddr_i(waddr_tile),
          .wdata_i(wdata_pad[column*TileWidth+:TileWidth])
      );
    end
  end

  // ===========================================================================
  // Read select
  // ===========================================================================

  // Free-running select register, since read data is defined only after a
  // read. A one-hot select with and-or terms maps to fewer than half the cells
  // of an indexed multiplexer.
  always_ff @(posedge clk_i) begin
    for (int row = 0; row < Rows; row++) begin
      read_hit_q[row] <= raddr_row == RowWidth'(row);
    end
  end

  always_comb begin
    rdata_o = '0;
    for (int row = 0; row < Rows; row++) begin
      rdata_o |= rdata_row[row][Width-1:0] & {Width{read_hit_q[row]}};
    end
  end

endmodule
