// -----------------------------------------------------------------------------
// kvr_csr_gated_reg.sv : clock-gated register with reset
// -----------------------------------------------------------------------------

module kvr_csr_gated_reg #(
    parameter int unsigned Width = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic             gated_clk;
  logic [Width-1:0] value_q;

  kvr_icg u_icg (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
    end else begin
      value_q <= d_i;
    end
  end

  assign q_o = value_q;

endmodule
