// -----------------------------------------------------------------------------
// kvr_cnu_recode.sv : weight recoding into signed digit terms
// -----------------------------------------------------------------------------

module kvr_cnu_recode #(
    parameter kvr_pkg::kvr_cfg_t Cfg = kvr_pkg::KvrDefaultCfg,
    localparam int unsigned WeightWidth = Cfg.WeightWidth,
    localparam int unsigned OffsetWidth = Cfg.OffsetWidth,
    localparam int unsigned Terms = WeightWidth / 2 + 1,
    localparam int unsigned SumWidth = WeightWidth + Cfg.AppWidth
) (
    input  logic [WeightWidth-1:0] weight_i,
    input  logic [OffsetWidth-1:0] offset_i,
    output logic [      Terms-1:0] one_o,
    output logic [      Terms-1:0] two_o,
    output logic [      Terms-1:0] neg_o,
    output logic [   SumWidth-1:0] bias_o
);

  localparam int unsigned AppWidth = Cfg.AppWidth;
  localparam int unsigned Frac = WeightWidth - 1;
  localparam int unsigned Digits = 2 * Terms;

  logic [  Digits:0] weight_ext;
  logic [Digits-1:0] digit_pos;
  logic [Digits-1:0] digit_neg;

  assign weight_ext = (Digits + 1)'(weight_i);

  // ===========================================================================
  // Non-adjacent form
  // ===========================================================================

  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int i = 0; i < Digits; i++) begin
      digit_pos[i] = 1'b0;
      digit_neg[i] = 1'b0;
      if (weight_ext[i] ^ carry) begin
        if (weight_ext[i+1]) begin
          digit_neg[i] = 1'b1;
          carry = 1'b1;
        end else begin
          digit_pos[i] = 1'b1;
          carry = 1'b0;
        end
      end else begin
        carry = weight_ext[i];
      end
    end
  end

  // ===========================================================================
  // Terms and lane bias
  // ===========================================================================

  // Two adjacent digits are never both nonzero, so each pair of positions
  // becomes one term that picks m or 2m. The lanes invert a negative term, and
  // its +1 and the lost sign extension go into the bias. The bias also holds
  // the rounding half and the offset, which is exact because the offset is
  // subtracted after the shift by Frac.
  always_comb begin
    bias_o = (SumWidth'(1) << (Frac - 1)) - (SumWidth'(offset_i) << Frac);
    for (int k = 0; k < Terms; k++) begin
      one_o[k] = digit_pos[2*k] | digit_neg[2*k];
      two_o[k] = digit_pos[2*k+1] | digit_neg[2*k+1];
      neg_o[k] = digit_neg[2*k] | digit_neg[2*k+1];
      if (neg_o[k]) begin
        bias_o = bias_o + (SumWidth'(1) << (2 * k)) - (SumWidth'(1) << (AppWidth + 2 * k));
      end
    end
  end

endmodule
