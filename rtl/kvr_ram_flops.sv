// -----------------------------------------------------------------------------
// kvr_ram_flops.sv : small memory array in clock-gated flops
// -----------------------------------------------------------------------------

module kvr_ram_flops #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 8,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  logic [Width-1:0] words[Depth];

  // ===========================================================================
  // Rows
  // ===========================================================================

  // Every row has its own clock gate in place of a hold multiplexer per bit
  for (genvar row = 0; row < Depth; row++) begin : g_row
    logic             row_enable;
    logic             row_clk;
    logic [Width-1:0] word_q;

    assign row_enable = we_i && (waddr_i == AddrWidth'(row));

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (row_enable),
        .test_en_i(1'b0),
        .clk_o    (row_clk)
    );

    always_ff @(posedge row_clk) begin
      word_q <= wdata_i;
    end

    assign words[row] = word_q;
  end

  // ===========================================================================
  // Read port
  // ===========================================================================

  // Read every cycle, since read data is defined only after a read
  always_ff @(posedge clk_i) begin
    rdata_o <= words[raddr_i];
  end

endmodule
