// -----------------------------------------------------------------------------
// kvr_ram_1r1w.sv : one-read one-write RAM wrapper
// -----------------------------------------------------------------------------

// Synthesis always takes the ASAP7 implementation
`ifdef SYNTHESIS
`ifndef KVR_USE_MACROS
`define KVR_USE_MACROS
`endif
`endif

module kvr_ram_1r1w #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 8,
    // A small array whose read multiplexer outweighs a macro can ask for one.
    // The behavioral model ignores it.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit ForceMacro = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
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

`ifdef KVR_USE_MACROS

  // ===========================================================================
  // Implementation
  // ===========================================================================

  if (ForceMacro || Depth * Width > kvr_ram_pkg::MaxFlopBits) begin : g_macros
    kvr_ram_tiled #(
        .Depth  (Depth),
        .Width  (Width),
        .TwoPort(1'b1)
    ) u_tiled (
        .clk_i  (clk_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i)
    );
  end else begin : g_flops
    kvr_ram_flops #(
        .Depth(Depth),
        .Width(Width)
    ) u_flops (
        .clk_i  (clk_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i)
    );
  end

`else

  // ===========================================================================
  // Behavioral model
  // ===========================================================================

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // Read data is X after a cycle without a read or with a write to the same address
  always_ff @(posedge clk_i) begin
    if (re_i && !(we_i && waddr_i == raddr_i)) begin
      rdata_o <= mem_q[raddr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ReadAddressInRange :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth)
  else $error("kvr_ram_1r1w: read address %0d beyond depth %0d", raddr_i, Depth);

  WriteAddressInRange :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth)
  else $error("kvr_ram_1r1w: write address %0d beyond depth %0d", waddr_i, Depth);

  EnablesKnown :
  assert property (@(posedge clk_i) !$isunknown({re_i, we_i}))
  else $error("kvr_ram_1r1w: unknown read or write enable");
`endif

endmodule
