// -----------------------------------------------------------------------------
// kvr_ram_macro.sv : one ASAP7 memory macro by table index
// -----------------------------------------------------------------------------

module kvr_ram_macro #(
    parameter int unsigned Macro = 0,
    localparam int unsigned Depth = kvr_ram_pkg::MacroDepth[Macro],
    localparam int unsigned Width = kvr_ram_pkg::MacroWidth[Macro],
    localparam int unsigned AddrWidth = $clog2(Depth)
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
  // Macro
  // ===========================================================================

  // Register files get a full write mask. Single-port macros take the write
  // address on a write and the read address otherwise.

  if (Macro == kvr_ram_pkg::Regfile32x46) begin : g_regfile_32x46
    logic [Width-1:0] mask;

    assign mask = '1;

    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (mask)
    );
  end else if (Macro == kvr_ram_pkg::Regfile64x64) begin : g_regfile_64x64
    logic [Width-1:0] mask;

    assign mask = '1;

    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (mask)
    );
  end else if (Macro == kvr_ram_pkg::Regfile128x64) begin : g_regfile_128x64
    logic [Width-1:0] mask;

    assign mask = '1;

    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wclk     (clk_i),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in (mask)
    );
  end else if (Macro == kvr_ram_pkg::Ram64x25) begin : g_ram_64x25
    logic                 enable;
    logic [AddrWidth-1:0] addr;

    assign enable = re_i | we_i;
    assign addr   = we_i ? waddr_i : raddr_i;

    fakeram7_64x25 u_macro (
        .clk    (clk_i),
        .ce_in  (enable),
        .we_in  (we_i),
        .addr_in(addr),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Macro == kvr_ram_pkg::Ram512x8) begin : g_ram_512x8
    logic                 enable;
    logic [AddrWidth-1:0] addr;

    assign enable = re_i | we_i;
    assign addr   = we_i ? waddr_i : raddr_i;

    fakeram_512x8 u_macro (
        .clk    (clk_i),
        .ce_in  (enable),
        .we_in  (we_i),
        .addr_in(addr),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Macro == kvr_ram_pkg::Ram2048x39) begin : g_ram_2048x39
    logic                 enable;
    logic [AddrWidth-1:0] addr;

    assign enable = re_i | we_i;
    assign addr   = we_i ? waddr_i : raddr_i;

    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (enable),
        .we_in  (we_i),
        .addr_in(addr),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_unknown
    $error("kvr_ram_macro: no macro with index %0d", Macro);
  end

endmodule
