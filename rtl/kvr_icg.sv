// -----------------------------------------------------------------------------
// kvr_icg.sv : integrated clock gate
// -----------------------------------------------------------------------------

module kvr_icg (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS

  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`else

  // Enable latch, transparent while the clock is low
  logic enable_q;

  always_latch begin
    if (!clk_i) begin
      enable_q = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & enable_q;

`endif

endmodule
