// -----------------------------------------------------------------------------
// kvr_ram_1rw.sv : single-port RAM wrapper
// -----------------------------------------------------------------------------

// Synthesis always takes the ASAP7 implementation
`ifdef SYNTHESIS
`ifndef KVR_USE_MACROS
`define KVR_USE_MACROS
`endif
`endif

module kvr_ram_1rw #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 8,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef KVR_USE_MACROS

  // ===========================================================================
  // Implementation
  // ===========================================================================

  logic write;

  assign write = req_i && we_i;

  if (Depth * Width > kvr_ram_pkg::MaxFlopBits) begin : g_macros
    logic read;

    assign read = req_i && !we_i;

    kvr_ram_tiled #(
        .Depth  (Depth),
        .Width  (Width),
        .TwoPort(1'b0)
    ) u_tiled (
        .clk_i  (clk_i),
        .re_i   (read),
        .raddr_i(addr_i),
        .rdata_o(rdata_o),
        .we_i   (write),
        .waddr_i(addr_i),
        .wdata_i(wdata_i)
    );
  end else begin : g_flops
    kvr_ram_flops #(
        .Depth(Depth),
        .Width(Width)
    ) u_flops (
        .clk_i  (clk_i),
        .raddr_i(addr_i),
        .rdata_o(rdata_o),
        .we_i   (write),
        .waddr_i(addr_i),
        .wdata_i(wdata_i)
    );
  end

`else

  // ===========================================================================
  // Behavioral model
  // ===========================================================================

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  // Read data is X after a cycle without a read
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  AddressInRange :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth)
  else $error("kvr_ram_1rw: address %0d beyond depth %0d", addr_i, Depth);

  EnablesKnown :
  assert property (@(posedge clk_i) !$isunknown({req_i, we_i}))
  else $error("kvr_ram_1rw: unknown request or write enable");
`endif

endmodule
